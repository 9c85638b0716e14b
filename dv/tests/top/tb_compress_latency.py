"""Latency of a 4 KiB compress job with lanes=1 and huff=fixed on 100-cycle memory: the
requirements' target is completion within 1,200 core cycles (server configuration), measured
from the doorbell's AXI4-Lite write to the record's last W beat. The figure is printed for both
configurations; the target is checked on the server configuration, for which it is stated."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

TARGET_CYCLES = 1200


@pyuvm.test()
class TbCompressLatency(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 306, "rd_latency": 100, "wr_latency": 100}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 3, msi=False)
        lat = []
        for i, kind in enumerate(("text", "binary", "mixed")):
            data = casegen.KINDS[kind](600 + i, 4096)
            c = jobs.compress(qs, data, Fmt.RAW, Level.FAST, lanes=1, name=f"latency/{kind}")
            await jobs.post(qs, [c])
            await d.wait_idle([qs], timeout_cycles=100_000)
            jobs.check_all([c])
            e = c.entry
            assert e.record.status == Status.OK
            cycles = self.clocks.core_cycles(e.t_record_ps - self.reg.accept_ps(e.doorbell))
            lat.append(cycles)
            self.log.info("4 KiB %s compress, lanes=1, fixed: %.0f core cycles from doorbell "
                          "to record (target %d)", kind, cycles, TARGET_CYCLES)
            print(f"[{self.cfg.name}] 4 KiB {kind} compress: {cycles:.0f} cycles doorbell to "
                  f"record", flush=True)
        if self.cfg.name == "server":
            assert max(lat) <= TARGET_CYCLES, f"latency {max(lat):.0f} > {TARGET_CYCLES} cycles"
