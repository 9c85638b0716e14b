"""gzip members with optional fields built by hand (RFC 1952, section 2.3): every combination
of FTEXT, FHCRC, FEXTRA, FNAME and FCOMMENT, long and empty fields, a wrong header CRC
(GZIP_HCRC at the HCRC field) and fields cut off by the end of the source (TRUNCATED)."""

import os
import struct
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402


def member(plain, flg, extra=b"", name=b"", comment=b"", bad_hcrc=False):
    hdr = bytearray([0x1F, 0x8B, 8, flg]) + struct.pack("<I", 0x5F5E0FF) + bytes([2, 3])
    if flg & 0x04:
        hdr += struct.pack("<H", len(extra)) + extra
    if flg & 0x08:
        hdr += name + b"\x00"
    if flg & 0x10:
        hdr += comment + b"\x00"
    if flg & 0x02:
        hdr += struct.pack("<H", (zlib.crc32(bytes(hdr)) & 0xFFFF) ^ (0x8000 if bad_hcrc else 0))
    c = zlib.compressobj(6, zlib.DEFLATED, -15, 8, zlib.Z_FIXED)
    body = c.compress(plain) + c.flush()
    return bytes(hdr) + body + struct.pack("<II", zlib.crc32(plain), len(plain))


@pyuvm.test()
class TbInflateGzip(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 403}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 5, msi=True)
        plain = casegen.mixed(5, 1500)
        extra = b"Ap\x06\x00abcdef" + bytes(range(200))
        cases = []
        for flg in range(0x20):
            s = member(plain, flg, extra=extra, name=b"name-" + bytes([65 + flg]) * 40,
                       comment=b"comment " * 9)
            assert zlib.decompress(s, 31) == plain
            cases.append(jobs.decompress(qs, s, Fmt.GZIP, plain=plain, name=f"flg{flg:#x}"))
        cases.append(jobs.decompress(qs, member(plain, 0x1E), Fmt.GZIP, plain=plain,
                                     name="empty_fields"))
        cases.append(jobs.decompress(qs, member(plain, 0x0A, name=b"x", bad_hcrc=True),
                                     Fmt.GZIP, name="bad_hcrc"))
        full = member(plain, 0x1C, extra=extra, name=b"abc", comment=b"def")
        for cut in (11, 13, 40, 12 + len(extra) + 2):
            cases.append(jobs.decompress(qs, full[:cut], Fmt.GZIP, cap=2000, name=f"cut{cut}"))
        for k in range(0, len(cases), 12):
            await jobs.post(qs, cases[k:k + 12])
            await d.wait_idle([qs], timeout_cycles=wait_cycles(cases[k:k + 12]))
        jobs.check_all(cases)
