"""Back-to-back jobs with no gaps, the next job presented while the lane is busy: error jobs of
every kind (data errors, unsupported, read and write errors, overflow) interleaved with normal
jobs of all formats, with random backpressure on the read, write and done ports."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import RESP_DECERR, RESP_SLVERR, Job, Timing


@pyuvm.test()
class IlaneB2bTest(IlaneBaseTest):
    def timing(self):
        t = Timing.random(0.25, burst=4)
        t.job_gap = 0.0
        return t

    async def body(self):
        rng = self.rng
        W = self.W
        errs = C.error_streams()
        jobs = []
        for i in range(90):
            kind = rng.choice(sorted(casegen.KINDS))
            data = casegen.KINDS[kind](rng.getrandbits(32), rng.choice((0, 1, 17, 200, 1500)))
            fmt = rng.choice(("raw", "zlib", "gzip"))
            level = rng.randint(0, 9)
            s = C.zstream(data, level, zlib.Z_FIXED if level else zlib.Z_DEFAULT_STRATEGY, fmt)
            r = rng.random()
            if r < 0.35:
                name, efmt, es = errs[rng.randrange(len(errs))]
                jobs.append(Job(es, efmt, name=f"err/{name}"))
            elif r < 0.45 and len(s) > 2 * W:
                k = rng.randrange((len(s) + W - 1) // W)
                jobs.append(Job(s, fmt, rd_err=(k, rng.choice((RESP_SLVERR, RESP_DECERR))),
                                name=f"rd_err/{fmt}/{kind}/beat{k}"))
            elif r < 0.5 and len(data) > 0:
                jobs.append(Job(s, fmt, plain=data, wr_err=RESP_SLVERR, name=f"wr_err/{fmt}"))
            elif r < 0.6 and len(data) > 0:
                jobs.append(Job(s, fmt, cap=rng.randrange(len(data)), name=f"ovf/{fmt}/{kind}"))
            elif r < 0.63:
                jobs.append(Job(s, fmt, first=0, last=1, name="stateful"))
            else:
                jobs.append(Job(s, fmt, plain=data, name=f"ok/{fmt}/l{level}/{kind}/{i}"))
        await self.run_jobs(jobs, "back to back", factor=4)
