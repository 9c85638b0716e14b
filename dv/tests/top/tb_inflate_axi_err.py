"""AXI errors during decompress jobs (decompression semantics page, completion record;
requirements, interfaces: SLVERR and DECERR end the job with a status, the queue continues):
SLVERR and DECERR on a source read (in a fixed-code stream and in a stored-block stream) and on a
destination write end the job with AXI_RD_ERR / AXI_WR_ERR, the response's error code and bit
offset 0 (the byte counts are not predicted by the specification); nothing is written past the
reported bytes_produced. Each failing job is followed on its queue by a good job, and on the
server a second queue runs good jobs at the same time (the other lane); those complete OK byte
for byte against the model."""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Err, Fmt, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402
from inflate_streams import check_valid, zlib_stream  # noqa: E402


@pyuvm.test()
class TbInflateAxiErr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 800_000, "seed": 417, "rd_latency": 30, "wr_latency": 30}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        nq = self.cfg.num_queues
        qa = await d.setup_queue(3 % nq, 4, msi=True)
        qb = await d.setup_queue(7 % nq, 4, msi=False) if nq > 4 else None
        plain = casegen.text(17, 12000)
        fixed = zlib_stream(plain, 6, zlib.Z_FIXED, Fmt.ZLIB)
        stored = zlib_stream(plain, 0, zlib.Z_DEFAULT_STRATEGY, Fmt.GZIP)
        check_valid(fixed, plain, Fmt.ZLIB, "fixed")
        check_valid(stored, plain, Fmt.GZIP, "stored")
        plan = [("rd", regs.SLVERR, Fmt.ZLIB, fixed), ("rd", regs.DECERR, Fmt.GZIP, stored),
                ("wr", regs.SLVERR, Fmt.GZIP, stored), ("wr", regs.DECERR, Fmt.ZLIB, fixed)]
        hits = []
        for where, resp, fmt, s in plan:
            bad = jobs.decompress(qa, s, fmt, plain=plain, name=f"{where}{resp}/{fmt.name}")
            good = jobs.decompress(qa, s, fmt, plain=plain, dst_offset=5, name="after")
            others = []
            if qb is not None:
                others = [jobs.decompress(qb, s, fmt, plain=plain, dst_offset=k, name=f"q{k}")
                          for k in range(2)]
            if where == "rd":
                r = self.mem.err_map.add(bad.src + len(s) // 2, 64, resp, read=True, write=False)
                status = Status.AXI_RD_ERR
            else:
                r = self.mem.err_map.add(bad.dst + 100, 64, resp, read=False, write=True)
                status = Status.AXI_WR_ERR
            err = Err.AXI_SLVERR if resp == regs.SLVERR else Err.AXI_DECERR
            await jobs.post(qa, [bad, good])
            jobs.expect_axi_error(bad, status, err)
            if others:
                await jobs.post(qb, others)
            queues = [qa] + ([qb] if qb is not None else [])
            await d.wait_idle(queues, timeout_cycles=wait_cycles([bad, good] + others))
            jobs.check_all([bad, good] + others)
            hits.append(r.hits)
            self.mem.err_map.clear()
        assert all(hits), f"an injected error range was never accessed: beats hit {hits}"
