"""gzip members with hand-built headers (RFC 1952, section 2.3): every combination of FTEXT,
FHCRC, FEXTRA, FNAME and FCOMMENT with random MTIME, XFL, OS and field lengths; with FHCRC
also a wrong HCRC (GZIP_HCRC at the field). Expected results from the model."""

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing


@pyuvm.test()
class IlaneGzipHdrTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    async def body(self):
        jobs = []
        for i, h in enumerate(C.gzip_field_variants(77)):
            data = casegen.text(i, 50 + 37 * i)
            jobs.append(Job(C.gzip_member(data, **h), "gzip", plain=data,
                            name=f"gzip/flags{h['flags']:#04x}"))
            if h["flags"] & C.GZ_FHCRC:
                good = C.gzip_header(**h)
                bad = (int.from_bytes(good[-2:], "little") ^ (1 << (i % 16)))
                s = C.gzip_member(data, **dict(h, hcrc=bad))
                jobs.append(Job(s, "gzip", name=f"gzip/flags{h['flags']:#04x}/bad_hcrc"))
        # An empty member with every field, and a stored body.
        h = dict(flags=0x1F, extra=b"\x01\x02", name=b"n", comment=b"c")
        jobs.append(Job(C.gzip_member(b"", **h), "gzip", plain=b"", name="gzip/all/empty"))
        data = casegen.binary(5, 3000)
        jobs.append(Job(C.gzip_member(data, raw=C.stored_stream(data, 1000), **h), "gzip",
                        plain=data, name="gzip/all/stored"))
        await self.run_jobs(jobs, "gzip headers", factor=3)
