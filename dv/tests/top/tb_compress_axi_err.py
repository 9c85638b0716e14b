"""AXI errors during compress jobs: SLVERR and DECERR on a source read and on a destination
write end the job with AXI_RD_ERR / AXI_WR_ERR and the response's error code (the model does not
predict the byte counts); the queue goes on, and the next jobs complete OK byte for byte."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Err, Fmt, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


@pyuvm.test()
class TbCompressAxiErr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 309, "rd_latency": 30, "wr_latency": 30}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(2, 4, msi=True)
        data = casegen.text(9, 12000)
        plan = [("rd", regs.SLVERR), ("rd", regs.DECERR), ("wr", regs.SLVERR),
                ("wr", regs.DECERR)]
        for where, resp in plan:
            bad = jobs.compress(qs, data, Fmt.ZLIB, Level.FAST, name=f"{where}{resp}")
            good = jobs.compress(qs, data[:5000], Fmt.GZIP, Level.DEFAULT, name="after")
            if where == "rd":
                self.mem.err_map.add(bad.src + 6000, 64, resp, read=True, write=False)
                status = Status.AXI_RD_ERR
            else:
                self.mem.err_map.add(bad.dst + 100, 64, resp, read=False, write=True)
                status = Status.AXI_WR_ERR
            err = Err.AXI_SLVERR if resp == regs.SLVERR else Err.AXI_DECERR
            await jobs.post(qs, [bad, good])
            jobs.expect_axi_error(bad, status, err)
            await d.wait_idle([qs], timeout_cycles=300_000)
            jobs.check_all([good])
            self.mem.err_map.clear()
