"""Decompress data errors from hand-made streams (decompression semantics page): bad block
type (first block, after a stored block, after a fixed block off a byte boundary), bad stored
length, literal/length symbols 286 and 287, distance symbols 30 and 31, a distance beyond the
bytes produced (also 32768 with 32767 bytes produced), bad zlib headers (CM, CINFO, FCHECK),
FDICT, bad gzip headers (ID1, ID2, CM, each reserved FLG bit), Adler-32, gzip CRC and ISIZE
mismatches, truncation (empty source, zlib header, gzip header and file name, stored length and
payload, a Huffman code, length and distance extra bits, the block's end, trailers), and
trailing bytes after the stream (not an error). Each case names the error code the
specification gives it and the test asserts that the model predicts that code (a stimulus
check); each record's status, error, bit offset, byte counts and checksum are checked against
the model, and the bytes decoded before the error are written and nothing else."""

import os
import struct
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.bitstream import (  # noqa: E402
    DIST_CODE,
    FIXED_DIST,
    FIXED_LITLEN,
    LENGTH_CODE,
    BitWriter,
)
from ampmodel.codes import Err, Fmt  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402
from inflate_streams import DeflateWriter  # noqa: E402


def fixed(symbols, final=1):
    """A fixed block from ('L', b), ('S', litlen symbol), ('D', dist symbol) or ('M', len,
    dist) items, padded to a byte."""
    bw = BitWriter()
    bw.bits(final, 1)
    bw.bits(1, 2)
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


def cut_inside(field):
    """A fixed block cut by the end of the source inside one field: ``code`` (a 9-bit literal
    code), ``length_extra`` (5 extra bits of length 200), ``dist_code`` or ``dist_extra`` (6
    extra bits of distance 200). 9-bit literals before the field move it one bit at a time
    until a byte boundary falls strictly inside it; the source ends at that boundary."""
    for pad in range(1, 9):
        bw = BitWriter()
        bw.bits(1, 1)
        bw.bits(1, 2)
        for _ in range(pad):
            bw.bits(*FIXED_LITLEN[0xC3])
        bw.bits(*FIXED_LITLEN[0x41])
        sym, ev, eb = LENGTH_CODE[258]
        bw.bits(*FIXED_LITLEN[sym])
        ds, dv, db = DIST_CODE[1]
        bw.bits(*FIXED_DIST[ds])
        pos = {"code": bw.bit_count}
        bw.bits(*FIXED_LITLEN[0xF0])  # a 9-bit code
        pos["code"] = (pos["code"], bw.bit_count)
        sym, ev, eb = LENGTH_CODE[200]
        bw.bits(*FIXED_LITLEN[sym])
        a = bw.bit_count
        bw.bits(ev, eb)
        pos["length_extra"] = (a, bw.bit_count)
        ds, dv, db = DIST_CODE[200]
        a = bw.bit_count
        bw.bits(*FIXED_DIST[ds])
        pos["dist_code"] = (a, bw.bit_count)
        a = bw.bit_count
        bw.bits(dv, db)
        pos["dist_extra"] = (a, bw.bit_count)
        lo, hi = pos[field]
        k = lo // 8 + 1
        if 8 * k < hi:
            bw.bits(*FIXED_LITLEN[256])
            bw.align()
            return bw.getvalue()[:k]
    raise AssertionError(f"no byte boundary inside {field}")


def zlib_stream(plain):
    c = zlib.compressobj(6, zlib.DEFLATED, 15, 8, zlib.Z_FIXED)
    return c.compress(plain) + c.flush()


def gzip_stream(plain):
    c = zlib.compressobj(6, zlib.DEFLATED, 31, 8, zlib.Z_FIXED)
    return c.compress(plain) + c.flush()


def error_streams():
    """(name, format, source bytes, error code the specification gives) of every case."""
    plain = casegen.text(3, 2000)
    z = zlib_stream(plain)
    g = gzip_stream(plain)
    lits = [("L", b) for b in b"abcdef"]
    w = DeflateWriter()
    w.stored_block(bytes(range(256)) * 128)  # 32768 bytes: the copy reaches the first
    w.fixed_block([(258, 32768), b"z"], final=True)
    far_ok = w.finish()
    w = DeflateWriter()
    w.stored_block(bytes(range(255)) * 128)  # 32640 bytes, 127 literals: one short
    w.fixed_block([b"q" * 127, (3, 32768)], check=False)
    far_bad = w.finish()
    w = DeflateWriter()
    w.fixed_block([b"odd"])
    w.bits(1, 1)
    w.bits(3, 2)
    fixed_btype11 = w.finish()
    w = DeflateWriter()
    w.fixed_block([b"abcdefgh", (10, 8), b"xyz"], final=True)
    fx = w.finish()
    st = b"\x01" + struct.pack("<HH", 40, 40 ^ 0xFFFF) + bytes(range(40))
    gname = bytes([0x1F, 0x8B, 8, 0x08, 0, 0, 0, 0, 0, 3]) + b"file-name"
    E = Err
    streams = [
        ("btype11", Fmt.RAW, b"\x07\x00", E.BAD_BLOCK_TYPE),
        ("stored_then_btype11", Fmt.RAW, b"\x00\x02\x00\xfd\xffhi\x06", E.BAD_BLOCK_TYPE),
        ("fixed_then_btype11", Fmt.RAW, fixed_btype11, E.BAD_BLOCK_TYPE),
        ("stored_len", Fmt.RAW, b"\x01\x05\x00\xfa\xfe" + b"x" * 5, E.BAD_STORED_LEN),
        ("lit286", Fmt.RAW, fixed(lits + [("S", 286)]), E.BAD_LITLEN_SYM),
        ("lit287", Fmt.RAW, fixed(lits + [("S", 287)]), E.BAD_LITLEN_SYM),
        ("dist30", Fmt.RAW, fixed(lits + [("S", 257), ("D", 30)]), E.BAD_DIST_SYM),
        ("dist31", Fmt.RAW, fixed(lits + [("S", 257), ("D", 31)]), E.BAD_DIST_SYM),
        ("too_far", Fmt.RAW, fixed(lits + [("M", 3, 7), ("S", 256)]), E.DIST_TOO_FAR),
        ("not_too_far", Fmt.RAW, fixed(lits + [("M", 10, 6), ("S", 256)]), E.NONE),
        ("too_far_32768", Fmt.RAW, far_bad, E.DIST_TOO_FAR),
        ("dist_32768_ok", Fmt.RAW, far_ok, E.NONE),
        ("zlib_cm", Fmt.ZLIB, bytes([0x77, 0x9C]) + z[2:], E.BAD_ZLIB_HDR),
        ("zlib_cinfo", Fmt.ZLIB, bytes([0x88, 0x1C]) + z[2:], E.BAD_ZLIB_HDR),
        ("zlib_fcheck", Fmt.ZLIB, bytes([z[0], z[1] ^ 1]) + z[2:], E.BAD_ZLIB_HDR),
        ("zlib_fdict", Fmt.ZLIB, bytes([0x78, 0xBB]) + b"\x00\x00\x00\x01" + z[2:],
         E.DICT_MISSING),
        ("zlib_adler", Fmt.ZLIB, z[:-1] + bytes([z[-1] ^ 0x40]), E.CHECKSUM_MISMATCH),
        ("gzip_id1", Fmt.GZIP, b"\x1e" + g[1:], E.BAD_GZIP_HDR),
        ("gzip_id2", Fmt.GZIP, g[:1] + b"\x8c" + g[2:], E.BAD_GZIP_HDR),
        ("gzip_cm", Fmt.GZIP, g[:2] + b"\x07" + g[3:], E.BAD_GZIP_HDR),
        ("gzip_flg5", Fmt.GZIP, g[:3] + b"\x20" + g[4:], E.BAD_GZIP_HDR),
        ("gzip_flg6", Fmt.GZIP, g[:3] + b"\x41" + g[4:], E.BAD_GZIP_HDR),
        ("gzip_flg", Fmt.GZIP, g[:3] + b"\x80" + g[4:], E.BAD_GZIP_HDR),
        ("gzip_crc", Fmt.GZIP, g[:-8] + bytes([g[-8] ^ 1]) + g[-7:], E.CHECKSUM_MISMATCH),
        ("gzip_isize", Fmt.GZIP, g[:-1] + bytes([g[-1] ^ 1]), E.ISIZE_MISMATCH),
        ("truncated_raw", Fmt.RAW, z[2:-4][: len(z) // 2], E.TRUNCATED),
        ("truncated_zlib_trailer", Fmt.ZLIB, z[:-2], E.TRUNCATED),
        ("truncated_zlib_header", Fmt.ZLIB, z[:1], E.TRUNCATED),
        ("truncated_gzip_header", Fmt.GZIP, g[:7], E.TRUNCATED),
        ("truncated_gzip_name", Fmt.GZIP, gname, E.TRUNCATED),
        ("truncated_gzip_isize", Fmt.GZIP, g[:-2], E.TRUNCATED),
        ("truncated_stored_len", Fmt.RAW, st[:3], E.TRUNCATED),
        ("truncated_stored_data", Fmt.RAW, st[:25], E.TRUNCATED),
        ("truncated_code", Fmt.RAW, cut_inside("code"), E.TRUNCATED),
        ("truncated_length_extra", Fmt.RAW, cut_inside("length_extra"), E.TRUNCATED),
        ("truncated_dist_code", Fmt.RAW, cut_inside("dist_code"), E.TRUNCATED),
        ("truncated_dist_extra", Fmt.RAW, cut_inside("dist_extra"), E.TRUNCATED),
        ("truncated_block_end", Fmt.RAW, fx[:-1], E.TRUNCATED),
        ("empty_source", Fmt.RAW, b"", E.TRUNCATED),
        ("trailing_bytes", Fmt.GZIP, g + b"\x00garbage", E.NONE),
        ("stored_ok", Fmt.RAW, b"\x01" + struct.pack("<HH", 3, 0xFFFC) + b"xyz", E.NONE),
    ]
    return streams


@pyuvm.test()
class TbInflateErrors(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 402}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(1, 5, msi=True)
        streams = error_streams()
        cases = [jobs.decompress(qs, s, fmt, cap=40000, name=name)
                 for name, fmt, s, _ in streams]
        for k in range(0, len(cases), 12):
            await jobs.post(qs, cases[k:k + 12])
            await d.wait_idle([qs], timeout_cycles=wait_cycles(cases[k:k + 12]))
        jobs.check_all(cases)
        wrong = [f"{c.name}: model predicts {c.entry.expected.err.name}, the case is for "
                 f"{want.name}" for c, (_, _, _, want) in zip(cases, streams)
                 if c.entry.expected.err != want]
        assert not wrong, f"stimulus does not reach its error: {wrong}"
        codes = {want for _, _, _, want in streams}
        self.log.info("%d cases, %d error codes", len(cases), len(codes))
