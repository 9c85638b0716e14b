"""Reset under traffic: a job of each format and block kind is cut by a reset at a random point
(reading, decoding, writing, waiting for the write status or for done.ready); the jobs after
the reset run normally from the lane's reset state (the fixed-code table fill included), with
random backpressure. Nothing is predicted for the job that the reset drops."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneResetTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    async def body(self):
        rng = self.rng
        env = self.env
        after = casegen.text(2, 900)
        for i in range(24):
            fmt = ("raw", "zlib", "gzip")[i % 3]
            level = (0, 6, 9)[(i // 3) % 3]
            data = casegen.KINDS[sorted(casegen.KINDS)[i % 6]](i, rng.randint(500, 6000))
            strat = zlib.Z_FIXED if level else zlib.Z_DEFAULT_STRATEGY
            victim = self.job(C.zstream(data, level, strat, fmt), fmt, plain=data,
                              name=f"victim{i}/{fmt}/l{level}")
            while victim.accept_cycle is None:
                await self.wait_cycles(1)
            # From a few cycles after the job handshake to after its output is written.
            await self.wait_cycles(rng.choice((0, 1, 3, 10, 50, 200, 600, 1500, 3000)))
            dropped = await env.reset_under_traffic()
            if dropped is None and not victim.done:
                env.violation(f"{victim}: neither completed nor dropped by the reset")
            jobs = [Job(C.zstream(after, 6, zlib.Z_FIXED, f), f, plain=after,
                        name=f"after_reset{i}/{f}") for f in ("raw", "zlib", "gzip")]
            await self.run_jobs(jobs, f"after reset {i}", factor=3)
        self.record(f"{env.resets} resets, {len(env.lost)} jobs dropped by them")
