"""Write errors: the output stream's status reports SLVERR or DECERR; the job ends with
AXI_WR_ERR and the error code, bit offset 0 (the write error has the highest priority, also
over an output overflow and a data error); the whole output is written; the next job runs
normally."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import RESP_DECERR, RESP_SLVERR, Job, Timing


@pyuvm.test()
class IlaneWrErrTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    async def body(self):
        ok = casegen.text(1, 500)
        okz = C.zstream(ok, 6, zlib.Z_FIXED, "zlib")
        jobs = []
        for i, fmt in enumerate(("raw", "zlib", "gzip", "raw", "zlib", "gzip")):
            data = casegen.KINDS[sorted(casegen.KINDS)[i]](i, 2000 + 999 * i)
            level = 0 if i % 3 == 0 else 6
            strat = zlib.Z_FIXED if level else zlib.Z_DEFAULT_STRATEGY
            s = C.zstream(data, level, strat, fmt)
            resp = RESP_SLVERR if i % 2 else RESP_DECERR
            jobs.append(Job(s, fmt, wr_err=resp, plain=data, name=f"{fmt}/l{level}/wr_err"))
            jobs.append(Job(okz, "zlib", plain=ok, name=f"ok_after/{fmt}/{i}"))
            jobs.append(Job(s, fmt, wr_err=resp, cap=len(data) - 1, name=f"{fmt}/wr_err+ovf"))
            jobs.append(Job(okz, "zlib", plain=ok, name=f"ok_after/{fmt}/ovf/{i}"))
        bad = okz[:-1] + bytes([okz[-1] ^ 1])
        jobs.append(Job(bad, "zlib", wr_err=RESP_SLVERR, name="zlib/wr_err+adler"))
        jobs.append(Job(okz, "zlib", plain=ok, name="ok_after/adler"))
        await self.run_jobs(jobs, "write errors", factor=3)
