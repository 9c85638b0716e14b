"""Every prefix of short streams as the source: a gzip member with every header field, a zlib
stream, a raw fixed block with matches and a stored block. Each prefix ends in TRUNCATED at
8 * src_len (or in the error the model finds first); the bytes decoded before the cut are
written."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneTruncateTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.1, burst=2)

    async def body(self):
        data = casegen.overlaps(4, 90)
        g = C.gzip_member(data, flags=0x1F, extra=b"\xAA\xBB\xCC", name=b"nm", comment=b"cmt")
        z = C.zstream(data, 6, zlib.Z_FIXED, "zlib")
        r = C.Bits().fixed(C.lits(b"abcd") + [("M", 20, 3), ("M", 258, 1)] +
                           C.lits(b"xy") + [("M", 35, 300 % 270)], final=True).value()
        s = C.stored_stream(casegen.text(2, 40))
        jobs = []
        for name, fmt, full in (("gzip", "gzip", g), ("zlib", "zlib", z), ("raw", "raw", r),
                                ("stored", "raw", s)):
            for n in range(len(full)):
                jobs.append(Job(full[:n], fmt, name=f"{name}[:{n}]"))
            jobs.append(Job(full, fmt, name=f"{name}/whole"))
        await self.run_jobs(jobs, "truncate", factor=3)
