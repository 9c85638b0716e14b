"""Long streams: 256 KiB of text with the fixed code (zlib), 256 KiB at level 0 (gzip, stored
blocks of 64 KiB and their boundaries), 65535 to 65537 bytes raw at level 0 and fixed, with
light backpressure."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneLongTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.05, burst=2)

    async def body(self):
        jobs = []
        big = casegen.mixed(11, 256 * 1024)
        txt = casegen.text(12, 256 * 1024)
        jobs.append(Job(C.zstream(txt, 6, zlib.Z_FIXED, "zlib"), "zlib", plain=txt,
                        name="zlib/fixed/text/256K"))
        jobs.append(Job(C.zstream(big, 0, zlib.Z_DEFAULT_STRATEGY, "gzip"), "gzip", plain=big,
                        name="gzip/l0/mixed/256K"))
        for n in (65535, 65536, 65537):
            data = casegen.binary(n, n)
            jobs.append(Job(C.zstream(data, 0, zlib.Z_DEFAULT_STRATEGY, "raw"), "raw",
                            plain=data, name=f"raw/l0/n{n}"))
            jobs.append(Job(C.stored_stream(data), "raw", plain=data, name=f"raw/stored/n{n}"))
        await self.run_jobs(jobs, "long", factor=2)
