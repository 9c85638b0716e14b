"""Output bytes per cycle on stored blocks (zlib level 0, 128 KiB, 64 KiB blocks) with no
backpressure and a two-cycle read latency; measured from the first to the last output beat and
from the job handshake to the result. The inflate lane page gives 16 B/cycle; the figure is
printed and recorded, not compared with a threshold."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneRateStoredTest(IlaneBaseTest):
    def timing(self):
        return Timing.none()

    async def body(self):
        n = 128 * 1024
        data = casegen.incompressible(32, n)
        s = C.zstream(data, 0, zlib.Z_DEFAULT_STRATEGY, "raw")
        job = Job(s, "raw", plain=data, name="rate/stored")
        await self.run_jobs([job], "rate")
        if not job.done or job.first_out_cycle is None:
            self.env.violation(f"{job}: no rate measured")
            return
        span = job.last_out_cycle - job.first_out_cycle + 1
        total = job.done_cycle - job.accept_cycle
        self.record(f"stored blocks: {n} output bytes: {n / span:.3f} output B/cycle first to "
                    f"last beat ({span} cycles), {n / total:.3f} B/cycle job to result "
                    f"({total} cycles)")
