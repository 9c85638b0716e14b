"""Latency of a 4 KiB compress job with lanes=1 and huff=dynamic on 100-cycle memory: the
requirements' target is completion within 2,400 core cycles (server configuration), measured
from the doorbell's AXI4-Lite write to the record's last W beat. Three inputs (text, binary,
mixed) run as the requirements' example job: zlib, level default, huff=dynamic, lanes=1,
prime=0. The dynamic path buffers the block, builds its table and then encodes it (no cut-through
as with huff=fixed, whose 1,200-cycle target tb_compress_latency checks). The figures are
printed for both configurations; the target is checked on the server configuration, for which
it is stated. Each record is checked against the model and each output byte for byte and by
zlib."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

TARGET_CYCLES = 2400


@pyuvm.test()
class TbCompressLatencyDyn(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 307, "rd_latency": 100, "wr_latency": 100}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 3, msi=False)
        lat = []
        for i, kind in enumerate(("text", "binary", "mixed")):
            data = casegen.KINDS[kind](600 + i, 4096)
            c = jobs.compress(qs, data, Fmt.ZLIB, Level.DEFAULT, huff=Huff.DYNAMIC, lanes=1,
                              prime=0, name=f"latency/{kind}/dynamic")
            await jobs.post(qs, [c])
            await d.wait_idle([qs], timeout_cycles=100_000)
            jobs.check_all([c])
            e = c.entry
            assert e.record.status == Status.OK, f"{c.name}: status {e.record.status}"
            cycles = self.clocks.core_cycles(e.t_record_ps - self.reg.accept_ps(e.doorbell))
            lat.append(cycles)
            self.log.info("4 KiB %s compress, lanes=1, dynamic: %.0f core cycles from doorbell "
                          "to record (target %d)", kind, cycles, TARGET_CYCLES)
            print(f"[{self.cfg.name}] 4 KiB {kind} compress, huff=dynamic: {cycles:.0f} cycles "
                  f"doorbell to record", flush=True)
        if self.cfg.name == "server":
            assert max(lat) <= TARGET_CYCLES, f"latency {max(lat):.0f} > {TARGET_CYCLES} cycles"
