"""Reset under traffic: a job of each format and block kind (stored, fixed, dynamic, and the
first job of a stateful stream, which saves its context record) is cut by a reset at a random
point (reading, building tables, decoding, writing, saving the record, waiting for the write
status or for done.ready); the jobs after the reset run normally from the lane's reset state
(the fixed-code table fill included), with random backpressure: a fixed and a dynamic job in
each format and a stateful stream of two jobs on a fresh record. Nothing is predicted for the
job that the reset drops."""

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
            strat = (zlib.Z_FIXED, zlib.Z_DEFAULT_STRATEGY)[(i // 9) % 2] if level else \
                zlib.Z_DEFAULT_STRATEGY
            vs = C.zstream(data, level, strat, fmt)
            if i % 4 == 3:
                victim = self.job(vs[:len(vs) // 2], fmt, first=1, last=0,
                                  ctx_addr=0x6000_0000_0000 + 0x10000 * i,
                                  name=f"victim{i}/{fmt}/l{level}/stateful_first")
            else:
                victim = self.job(vs, fmt, plain=data, name=f"victim{i}/{fmt}/l{level}/s{strat}")
            while victim.accept_cycle is None:
                await self.wait_cycles(1)
            # From a few cycles after the job handshake to after its output is written.
            await self.wait_cycles(rng.choice((0, 1, 3, 10, 50, 200, 600, 1500, 3000)))
            dropped = await env.reset_under_traffic()
            if dropped is None and not victim.done:
                env.violation(f"{victim}: neither completed nor dropped by the reset")
            jobs = [Job(C.zstream(after, 6, st, f), f, plain=after, name=f"after_reset{i}/{f}/{st}")
                    for f in ("raw", "zlib", "gzip")
                    for st in (zlib.Z_FIXED, zlib.Z_DEFAULT_STRATEGY)]
            two = C.zstream(after, 6, zlib.Z_DEFAULT_STRATEGY, "gzip")
            ctx = 0x6100_0000_0000 + 0x10000 * i
            jobs.append(Job(two[:len(two) // 2], "gzip", first=1, last=0, ctx_addr=ctx,
                            name=f"after_reset{i}/stateful0"))
            jobs.append(Job(two[len(two) // 2:], "gzip", first=0, last=1, ctx_addr=ctx,
                            name=f"after_reset{i}/stateful1"))
            await self.run_jobs(jobs, f"after reset {i}", factor=3)
        self.record(f"{env.resets} resets, {len(env.lost)} jobs dropped by them")
