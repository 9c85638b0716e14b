"""Output bytes per cycle on fixed-code streams of 96 KiB with no backpressure and a two-cycle
read latency: text and runs (zlib, fixed code: matches and literals) and random bytes in
hand-built fixed blocks (literals only; zlib would store them); measured from the
first to the last output beat and from the job handshake to the result. The inflate lane page
gives one literal per cycle and two to three decode cycles per match; the figures are printed
and recorded, not compared with a threshold."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneRateFixedTest(IlaneBaseTest):
    def timing(self):
        return Timing.none()

    async def body(self):
        n = 96 * 1024
        for kind in ("text", "literals", "runs"):
            if kind == "literals":
                data = casegen.incompressible(31, n)
                b = C.Bits()
                for i in range(0, n, 16384):
                    b.fixed(C.lits(data[i:i + 16384]), final=i + 16384 >= n)
                s = b.value()
            else:
                data = casegen.KINDS[kind](31, n)
                s = C.zstream(data, 6, zlib.Z_FIXED, "raw")
            job = Job(s, "raw", plain=data, name=f"rate/fixed/{kind}")
            await self.run_jobs([job], "rate")
            if not job.done or job.first_out_cycle is None:
                self.env.violation(f"{job}: no rate measured")
                continue
            span = job.last_out_cycle - job.first_out_cycle + 1
            total = job.done_cycle - job.accept_cycle
            self.record(f"fixed code, {kind}: {n} output bytes from {len(s)} source bytes: "
                        f"{n / span:.3f} output B/cycle first to last beat ({span} cycles), "
                        f"{n / total:.3f} B/cycle job to result ({total} cycles)")
