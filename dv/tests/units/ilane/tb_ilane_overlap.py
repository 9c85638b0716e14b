"""Directed copies in hand-built fixed blocks: distances 1 to 15 with lengths 3 to 258
(overlapping, the pattern replicated), distances 16 to 64 around the copy engine's 16-byte beat
and recent-output sizes, and copies at distance 32768 (and 32767) after 32 KiB of stored
history, with random backpressure."""

import pyuvm

import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing

SHORT = list(range(3, 40)) + [47, 48, 49, 63, 64, 65, 100, 127, 128, 129, 200, 255, 256, 257, 258]


@pyuvm.test()
class IlaneOverlapTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    async def body(self):
        jobs = []
        for d in range(1, 16):
            jobs.append(Job(C.overlap_stream(d, [d], SHORT), "raw", name=f"overlap/d{d}"))
        mid = [16, 17, 20, 24, 31, 32, 33, 40, 47, 48, 49, 50, 63, 64]
        jobs.append(Job(C.overlap_stream(99, mid, [3, 15, 16, 17, 32, 33, 48, 100, 258]), "raw",
                        name="overlap/d16-64"))
        jobs.append(Job(C.far_copy_stream(5), "raw", name="far/d32768"))
        # Copies at every distance 1..15 in one block, back to back, lengths 3 and 258.
        items = C.lits(bytes(range(1, 16)))
        for d in range(1, 16):
            items += [("M", 3, d), ("M", 258, d), ("M", 4, d)]
        jobs.append(Job(C.Bits().fixed(items, final=True).value(), "raw",
                        name="overlap/all-d/back-to-back"))
        await self.run_jobs(jobs, "overlap", factor=3)
