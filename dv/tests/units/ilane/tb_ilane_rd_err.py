"""Read errors: SLVERR or DECERR on a chosen beat of the source (the first, one in the middle of
the stream, the beat holding the trailer), with and without backpressure; the job ends with
AXI_RD_ERR and the error code, bit offset 0, the bytes written a prefix of the output decoded
before the failing beat; the next job runs normally. An error on a beat after the end of the
stream is not needed and not reported (the model's result of the bytes before it)."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import RESP_DECERR, RESP_SLVERR, Job, Timing


@pyuvm.test()
class IlaneRdErrTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    async def body(self):
        W = self.W
        ok = casegen.text(1, 500)
        okz = C.zstream(ok, 6, zlib.Z_FIXED, "gzip")
        jobs = []
        for i, (fmt, level) in enumerate((("raw", 6), ("zlib", 0), ("gzip", 6), ("zlib", 9),
                                          ("raw", 0))):
            data = casegen.mixed(i, 6000)
            strat = zlib.Z_FIXED if level else zlib.Z_DEFAULT_STRATEGY
            s = C.zstream(data, level, strat, fmt)
            nbeats = (len(s) + W - 1) // W
            for k in sorted({0, 1, nbeats // 3, nbeats // 2, nbeats - 1}):
                resp = RESP_SLVERR if (i + k) % 2 else RESP_DECERR
                jobs.append(Job(s, fmt, rd_err=(k, resp), name=f"{fmt}/l{level}/err_beat{k}"))
                jobs.append(Job(okz, "gzip", plain=ok, name=f"ok_after/{fmt}/beat{k}"))
        # Failing beat after the end of the stream (trailing bytes).
        data = casegen.text(5, 300)
        s = C.zstream(data, 6, zlib.Z_FIXED, "zlib")
        tail = s + bytes(4 * W)
        k = (len(s) + W - 1) // W + 2
        jobs.append(Job(tail, "zlib", rd_err=(k, RESP_SLVERR), name="zlib/err_after_end"))
        jobs.append(Job(okz, "gzip", plain=ok, name="ok_after/err_after_end"))
        await self.run_jobs(jobs, "read errors", factor=3)
