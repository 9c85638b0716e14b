"""Decompress data errors from hand-made streams (decompression semantics page): bad block
type, bad stored length, literal/length symbols 286 and 287, distance symbols 30 and 31, a
distance beyond the bytes produced, bad zlib headers, FDICT, Adler-32, gzip CRC and ISIZE
mismatches, truncation, and trailing bytes after the stream (not an error). Each record's
status, error, bit offset, byte counts and checksum against the model; the bytes decoded
before the error are written and nothing else."""

import os
import struct
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.bitstream import DIST_CODE, FIXED_DIST, FIXED_LITLEN, BitWriter  # noqa: E402
from ampmodel.codes import Fmt  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


def fixed(symbols, final=1):
    """A fixed block from ('L', b), ('S', litlen symbol), ('D', dist symbol) or ('M', len,
    dist) items, padded to a byte."""
    bw = BitWriter()
    bw.bits(final, 1)
    bw.bits(1, 2)
    from ampmodel.bitstream import LENGTH_CODE
    for it in symbols:
        if it[0] == "L":
            bw.bits(*FIXED_LITLEN[it[1]])
        elif it[0] == "S":
            bw.bits(*FIXED_LITLEN[it[1]])
        elif it[0] == "D":
            bw.bits(*FIXED_DIST[it[1]])
        else:
            sym, ev, eb = LENGTH_CODE[it[1]]
            bw.bits(*FIXED_LITLEN[sym])
            bw.bits(ev, eb)
            ds, dv, db = DIST_CODE[it[2]]
            bw.bits(*FIXED_DIST[ds])
            bw.bits(dv, db)
    bw.align()
    return bw.getvalue()


def zlib_stream(plain):
    c = zlib.compressobj(6, zlib.DEFLATED, 15, 8, zlib.Z_FIXED)
    return c.compress(plain) + c.flush()


def gzip_stream(plain):
    c = zlib.compressobj(6, zlib.DEFLATED, 31, 8, zlib.Z_FIXED)
    return c.compress(plain) + c.flush()


@pyuvm.test()
class TbInflateErrors(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 402}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(1, 5, msi=True)
        plain = casegen.text(3, 2000)
        z = zlib_stream(plain)
        g = gzip_stream(plain)
        lits = [("L", b) for b in b"abcdef"]
        streams = [
            ("btype11", Fmt.RAW, b"\x07\x00"),
            ("stored_then_btype11", Fmt.RAW, b"\x00\x02\x00\xfd\xffhi\x06"),
            ("stored_len", Fmt.RAW, b"\x01\x05\x00\xfa\xfe" + b"x" * 5),
            ("lit286", Fmt.RAW, fixed(lits + [("S", 286)])),
            ("lit287", Fmt.RAW, fixed(lits + [("S", 287)])),
            ("dist30", Fmt.RAW, fixed(lits + [("S", 257), ("D", 30)])),
            ("dist31", Fmt.RAW, fixed(lits + [("S", 257), ("D", 31)])),
            ("too_far", Fmt.RAW, fixed(lits + [("M", 3, 7), ("S", 256)])),
            ("not_too_far", Fmt.RAW, fixed(lits + [("M", 10, 6), ("S", 256)])),
            ("zlib_cm", Fmt.ZLIB, bytes([0x77, 0x9C]) + z[2:]),
            ("zlib_fcheck", Fmt.ZLIB, bytes([z[0], z[1] ^ 1]) + z[2:]),
            ("zlib_fdict", Fmt.ZLIB, bytes([0x78, 0xBB]) + b"\x00\x00\x00\x01" + z[2:]),
            ("zlib_adler", Fmt.ZLIB, z[:-1] + bytes([z[-1] ^ 0x40])),
            ("gzip_id1", Fmt.GZIP, b"\x1e" + g[1:]),
            ("gzip_flg", Fmt.GZIP, g[:3] + b"\x80" + g[4:]),
            ("gzip_crc", Fmt.GZIP, g[:-8] + bytes([g[-8] ^ 1]) + g[-7:]),
            ("gzip_isize", Fmt.GZIP, g[:-1] + bytes([g[-1] ^ 1])),
            ("truncated_raw", Fmt.RAW, z[2:-4][: len(z) // 2]),
            ("truncated_zlib_trailer", Fmt.ZLIB, z[:-2]),
            ("truncated_gzip_header", Fmt.GZIP, g[:7]),
            ("empty_source", Fmt.RAW, b""),
            ("trailing_bytes", Fmt.GZIP, g + b"\x00garbage"),
            ("stored_ok", Fmt.RAW, b"\x01" + struct.pack("<HH", 3, 0xFFFC) + b"xyz"),
        ]
        cases = [jobs.decompress(qs, s, fmt, cap=4096, name=name) for name, fmt, s in streams]
        for k in range(0, len(cases), 12):
            await jobs.post(qs, cases[k:k + 12])
            await d.wait_idle([qs], timeout_cycles=300_000)
        jobs.check_all(cases)
