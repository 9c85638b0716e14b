"""Every data error and unsupported case of the decompression semantics page, at several bit
positions, each followed by normal jobs (the lane recovers): BAD_BLOCK_TYPE, BAD_STORED_LEN,
BAD_LITLEN_SYM (286, 287), BAD_DIST_SYM (30, 31), DIST_TOO_FAR (one past the bytes produced, and
the largest legal distance), BAD_ZLIB_HDR (CM, CINFO, FCHECK, a one-byte source), DICT_MISSING
(FDICT set, no dictionary), BAD_GZIP_HDR (ID1, ID2, CM, each reserved FLG bit), GZIP_HCRC,
CHECKSUM_MISMATCH (zlib, gzip), ISIZE_MISMATCH, TRUNCATED, UNSUP_STATEFUL and bytes after the
end of the stream (no error). Codes, bit offsets, counts and checksums from the model;
UNSUP_STATEFUL from the inflate lane page (all counts and the checksum zero, no read, no
stream)."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneErrorsTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.15, burst=3)

    async def body(self):
        ok = casegen.text(9, 700)
        okz = C.zstream(ok, 6, zlib.Z_FIXED, "zlib")
        jobs = []
        for name, fmt, s in C.error_streams():
            jobs.append(Job(s, fmt, name=name))
            jobs.append(Job(okz, "zlib", plain=ok, name=f"ok_after/{name}"))
        for first, last in ((0, 0), (1, 0), (0, 1)):
            jobs.append(Job(okz, "zlib", first=first, last=last, name=f"stateful/{first}{last}"))
            jobs.append(Job(okz, "zlib", plain=ok, name=f"ok_after/stateful{first}{last}"))
        await self.run_jobs(jobs, "errors", factor=3)
