"""Self-tests of the inflate model: Python zlib streams (levels, strategies, formats), gzip
optional fields built by hand, and hand-made error streams."""

import random
import struct
import zlib

import casegen
import pytest

from ampmodel import framing
from ampmodel.bitstream import FIXED_DIST, FIXED_LITLEN, BitWriter, write_fixed_block
from ampmodel.codes import Err, Fmt, Level, Status
from ampmodel.config import Config
from ampmodel.descriptor import Descriptor
from ampmodel.inflate import inflate
from ampmodel.job import compress_bytes, expected_result

WBITS = {Fmt.RAW: -15, Fmt.ZLIB: 15, Fmt.GZIP: 31}
STRATEGIES = {
    "default": zlib.Z_DEFAULT_STRATEGY,
    "filtered": zlib.Z_FILTERED,
    "huffman_only": zlib.Z_HUFFMAN_ONLY,
    "rle": zlib.Z_RLE,
    "fixed": zlib.Z_FIXED,
}


def zstream(data, fmt, level, strategy=zlib.Z_DEFAULT_STRATEGY, memlevel=8):
    c = zlib.compressobj(level, zlib.DEFLATED, WBITS[fmt], memlevel, strategy)
    return c.compress(data) + c.flush()


def _ok(r, data, stream, fmt):
    assert (r.status, r.err, r.err_bit_offset) == (Status.OK, Err.NONE, 0)
    assert r.output == data
    assert r.bytes_produced == len(data)
    assert r.bytes_consumed == len(stream)
    want = zlib.adler32(data) if fmt == Fmt.ZLIB else zlib.crc32(data)
    assert r.checksum == want


# ------------------------------------------------------------------------------------------------
# zlib streams
# ------------------------------------------------------------------------------------------------
@pytest.mark.parametrize("fmt", [Fmt.RAW, Fmt.ZLIB, Fmt.GZIP], ids=lambda f: f.name)
@pytest.mark.parametrize("strategy", sorted(STRATEGIES))
def test_zlib_streams_all_levels(fmt, strategy):
    for level in range(10):
        for i, kind in enumerate(("text", "binary", "runs", "incompressible", "mixed")):
            n = (0, 1, 300, 5000, 70000)[(level + i) % 5]
            data = casegen.KINDS[kind](level * 10 + i, n)
            stream = zstream(data, fmt, level, STRATEGIES[strategy])
            tail = bytes([0xA5, 0x5A, 0x00])  # bytes after the stream are not read
            _ok(inflate(stream + tail, fmt, allow_dynamic=True), data, stream, fmt)
            r = inflate(stream, fmt)
            if r.status == Status.OK:
                _ok(r, data, stream, fmt)
            else:
                # This release: a dynamic block stops the job; the output so far is a prefix.
                assert (r.status, r.err) == (Status.UNSUPPORTED, Err.UNSUP_DYN_BLOCK)
                assert data.startswith(r.output)
                assert r.bytes_consumed == r.err_bit_offset >> 3
                assert strategy != "fixed" and level != 0


@pytest.mark.parametrize("fmt", [Fmt.RAW, Fmt.ZLIB, Fmt.GZIP], ids=lambda f: f.name)
def test_fixed_and_stored_need_no_dynamic(fmt):
    data = casegen.mixed(9, 100000)
    for level in range(10):
        stream = zstream(data, fmt, level, zlib.Z_FIXED)
        _ok(inflate(stream, fmt), data, stream, fmt)
    stream = zstream(data, fmt, 0)
    _ok(inflate(stream, fmt), data, stream, fmt)


def test_first_dynamic_block_offset():
    data = casegen.text(3, 20000)
    hdr_bits = {Fmt.RAW: 0, Fmt.ZLIB: 16, Fmt.GZIP: 80}
    for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
        stream = zstream(data, fmt, 6)
        r = inflate(stream, fmt)
        # zlib's first block for this text is dynamic (checked with the second decoder pass).
        assert (r.status, r.err, r.err_bit_offset) == (Status.UNSUPPORTED, Err.UNSUP_DYN_BLOCK,
                                                       hdr_bits[fmt])
        assert r.output == b"" and r.bytes_produced == 0
        assert r.bytes_consumed == hdr_bits[fmt] // 8
        assert r.checksum == (1 if fmt == Fmt.ZLIB else 0)


def test_zlib_memlevels_and_small_windows():
    data = casegen.mixed(4, 60000)
    for wbits in (9, 10, 12, 15):
        for memlevel in (1, 9):
            c = zlib.compressobj(6, zlib.DEFLATED, wbits, memlevel)
            stream = c.compress(data) + c.flush()
            _ok(inflate(stream, Fmt.ZLIB, allow_dynamic=True), data, stream, Fmt.ZLIB)


@pytest.mark.parametrize("cfg", [Config.server(), Config.bringup()], ids=lambda c: c.name)
def test_model_compress_roundtrip(cfg):
    for i, kind in enumerate(sorted(casegen.KINDS)):
        data = casegen.KINDS[kind](i, 30000)
        for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
            stream = compress_bytes(data, cfg, fmt, Level.DEFAULT)[0]
            _ok(inflate(stream, fmt), data, stream, fmt)


def test_distance_32768_and_long_history():
    rng = random.Random(1)
    data = rng.randbytes(40000)
    data = data + data[40000 - 32768:40000 - 32768 + 258] * 2
    stream = zstream(data, Fmt.RAW, 9)
    _ok(inflate(stream, Fmt.RAW, allow_dynamic=True), data, stream, Fmt.RAW)


# ------------------------------------------------------------------------------------------------
# gzip optional fields, built by hand
# ------------------------------------------------------------------------------------------------
def gzip_member(data, flg=0, extra=None, name=None, comment=None, hcrc_ok=True, mtime=0,
                xfl=0, os_=3, body=None):
    hdr = bytearray([0x1F, 0x8B, 8, flg]) + struct.pack("<I", mtime) + bytes([xfl, os_])
    if flg & 0x04:
        hdr += struct.pack("<H", len(extra)) + extra
    if flg & 0x08:
        hdr += name + b"\x00"
    if flg & 0x10:
        hdr += comment + b"\x00"
    hcrc_off = len(hdr)
    if flg & 0x02:
        v = zlib.crc32(bytes(hdr)) & 0xFFFF
        if not hcrc_ok:
            v ^= 0x0100
        hdr += struct.pack("<H", v)
    if body is None:
        body = zstream(data, Fmt.RAW, 6, zlib.Z_FIXED)
    trailer = struct.pack("<II", zlib.crc32(data), len(data) & 0xFFFFFFFF)
    return bytes(hdr) + body + trailer, hcrc_off


def test_gzip_optional_fields():
    data = casegen.text(8, 3000)
    extra = b"AB\x04\x00wxyz" + bytes(range(40))
    for flg in range(0x20):
        stream, _ = gzip_member(data, flg, extra=extra, name=b"file.txt", comment=b"a comment",
                                mtime=0x12345678, xfl=2, os_=255)
        assert zlib.decompress(stream, 31) == data
        _ok(inflate(stream, Fmt.GZIP), data, stream, Fmt.GZIP)
    # Empty name, comment and extra field.
    stream, _ = gzip_member(data, 0x1E, extra=b"", name=b"", comment=b"")
    _ok(inflate(stream, Fmt.GZIP), data, stream, Fmt.GZIP)


def test_gzip_hcrc_mismatch():
    data = b"hello"
    stream, off = gzip_member(data, 0x0A, name=b"n", hcrc_ok=False)
    r = inflate(stream, Fmt.GZIP)
    assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, Err.GZIP_HCRC, 8 * off)
    assert r.bytes_consumed == off and r.bytes_produced == 0 and r.checksum == 0


def test_gzip_bad_header_bytes():
    good, _ = gzip_member(b"xyz")
    for pos, val in ((0, 0x1E), (1, 0x8C), (2, 7), (3, 0x20), (3, 0x40), (3, 0x80)):
        s = bytearray(good)
        s[pos] = val
        r = inflate(bytes(s), Fmt.GZIP)
        assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, Err.BAD_GZIP_HDR, 8 * pos)
        assert r.bytes_consumed == pos
    # The first offending byte gives the offset.
    s = bytearray(good)
    s[1] = 0
    s[2] = 0
    assert inflate(bytes(s), Fmt.GZIP).err_bit_offset == 8


def test_gzip_trailer_errors():
    data = casegen.text(2, 1000)
    stream = zstream(data, Fmt.GZIP, 6, zlib.Z_FIXED)
    n = len(stream)
    s = bytearray(stream)
    s[n - 8] ^= 1
    r = inflate(bytes(s), Fmt.GZIP)
    assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, Err.CHECKSUM_MISMATCH,
                                                   8 * (n - 8))
    assert r.output == data and r.checksum == zlib.crc32(data) and r.bytes_consumed == n - 8
    s = bytearray(stream)
    s[n - 1] ^= 0x80
    r = inflate(bytes(s), Fmt.GZIP)
    assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, Err.ISIZE_MISMATCH,
                                                   8 * (n - 4))
    # CRC checked first.
    s[n - 8] ^= 1
    assert inflate(bytes(s), Fmt.GZIP).err == Err.CHECKSUM_MISMATCH


# ------------------------------------------------------------------------------------------------
# zlib header and trailer
# ------------------------------------------------------------------------------------------------
def _zhdr(cmf, flevel=2, fdict=0, fix=True):
    flg = (flevel << 6) | (fdict << 5)
    if fix:
        flg |= (31 - (cmf * 256 + flg) % 31) % 31
    return bytes([cmf, flg])


def test_zlib_header_errors():
    body = zstream(b"abc", Fmt.RAW, 6, zlib.Z_FIXED) + zlib.adler32(b"abc").to_bytes(4, "big")
    for cinfo in range(8):
        s = _zhdr((cinfo << 4) | 8) + body
        _ok(inflate(s, Fmt.ZLIB), b"abc", s, Fmt.ZLIB)
    for cmf in (0x87, 0x77, 0x79, 0xF8):
        r = inflate(_zhdr(cmf) + body, Fmt.ZLIB)
        assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, Err.BAD_ZLIB_HDR, 0)
    h = bytearray(_zhdr(0x78))
    h[1] ^= 1
    r = inflate(bytes(h) + body, Fmt.ZLIB)
    assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed) == (
        Status.DATA_ERR, Err.BAD_ZLIB_HDR, 0, 0)
    r = inflate(_zhdr(0x78, fdict=1) + b"\x00\x00\x00\x01" + body, Fmt.ZLIB)
    assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed) == (
        Status.UNSUPPORTED, Err.UNSUP_FDICT, 8, 1)


def test_zlib_adler_mismatch():
    data = casegen.binary(1, 2000)
    stream = zstream(data, Fmt.ZLIB, 6, zlib.Z_FIXED)
    for k in range(4):
        s = bytearray(stream)
        s[len(s) - 4 + k] ^= 0x10
        r = inflate(bytes(s), Fmt.ZLIB)
        assert (r.status, r.err, r.err_bit_offset) == (
            Status.DATA_ERR, Err.CHECKSUM_MISMATCH, 8 * (len(s) - 4))
        assert r.output == data and r.checksum == zlib.adler32(data)


# ------------------------------------------------------------------------------------------------
# Hand-made block errors
# ------------------------------------------------------------------------------------------------
def _fixed_header(bw, final=1):
    bw.bits(final, 1)
    bw.bits(1, 2)


def _stop(r):
    return (r.status, r.err, r.err_bit_offset)


def test_bad_block_type():
    r = inflate(b"\x07\x00", Fmt.RAW)  # BFINAL 1, BTYPE 11
    assert _stop(r) == (Status.DATA_ERR, Err.BAD_BLOCK_TYPE, 0)
    # After a stored block of 2 bytes: the second block header starts at bit 48.
    s = b"\x00\x02\x00\xfd\xff" + b"hi" + b"\x06"
    r = inflate(s, Fmt.RAW)
    assert _stop(r) == (Status.DATA_ERR, Err.BAD_BLOCK_TYPE, 56)
    assert r.output == b"hi" and r.bytes_consumed == 7 and r.checksum == zlib.crc32(b"hi")


def test_dynamic_block_unsupported_offset():
    bw = BitWriter()
    write_fixed_block(bw, [("L", 65), ("L", 66)], final=False)
    off = bw.bit_count
    bw.bits(1, 1)
    bw.bits(2, 2)
    bw.bits(0, 8 - bw.bit_count % 8)
    r = inflate(bw.getvalue() + bytes(8), Fmt.RAW)
    assert _stop(r) == (Status.UNSUPPORTED, Err.UNSUP_DYN_BLOCK, off)
    assert r.output == b"AB" and r.bytes_consumed == off // 8


def test_bad_stored_len():
    r = inflate(b"\x01\x05\x00\xfa\xfe" + b"x" * 5, Fmt.RAW)
    assert _stop(r) == (Status.DATA_ERR, Err.BAD_STORED_LEN, 8)
    r = inflate(b"\x01\x05\x00\xfa\xff" + b"x" * 5, Fmt.RAW)
    assert _stop(r) == (Status.OK, Err.NONE, 0) and r.output == b"x" * 5
    # Zero-length stored block.
    r = inflate(b"\x01\x00\x00\xff\xff", Fmt.RAW)
    assert _stop(r) == (Status.OK, Err.NONE, 0) and r.output == b"" and r.bytes_consumed == 5


@pytest.mark.parametrize("sym", [286, 287])
def test_bad_litlen_symbol(sym):
    bw = BitWriter()
    _fixed_header(bw)
    bw.bits(*FIXED_LITLEN[ord("z")])
    off = bw.bit_count
    bw.bits(*FIXED_LITLEN[sym])
    bw.align()
    r = inflate(bw.getvalue() + bytes(4), Fmt.RAW)
    assert _stop(r) == (Status.DATA_ERR, Err.BAD_LITLEN_SYM, off)
    assert r.output == b"z" and r.bytes_consumed == off // 8


@pytest.mark.parametrize("dsym", [30, 31])
def test_bad_dist_symbol(dsym):
    bw = BitWriter()
    _fixed_header(bw)
    for b in b"abcd":
        bw.bits(*FIXED_LITLEN[b])
    bw.bits(*FIXED_LITLEN[257])  # length 3
    off = bw.bit_count
    bw.bits(*FIXED_DIST[dsym])
    bw.align()
    r = inflate(bw.getvalue() + bytes(4), Fmt.RAW)
    assert _stop(r) == (Status.DATA_ERR, Err.BAD_DIST_SYM, off)
    assert r.output == b"abcd"


def _match_stream(prefix_len, dist):
    """A stored block of prefix_len bytes, then a final fixed block with match(3, dist)."""
    rng = random.Random(prefix_len)
    prefix = rng.randbytes(prefix_len)
    bw = BitWriter()
    rest = prefix
    while True:
        chunk, rest = rest[:65535], rest[65535:]
        bw.bits(0, 1)
        bw.bits(0, 2)
        bw.align()
        bw.raw_bytes(struct.pack("<HH", len(chunk), len(chunk) ^ 0xFFFF) + chunk)
        if not rest:
            break
    _fixed_header(bw)
    bw.bits(*FIXED_LITLEN[257])
    off = bw.bit_count
    from ampmodel.bitstream import DIST_CODE
    dsym, dv, db = DIST_CODE[dist]
    bw.bits(*FIXED_DIST[dsym])
    bw.bits(dv, db)
    bw.bits(*FIXED_LITLEN[256])
    bw.align()
    return prefix, bw.getvalue(), off


def test_dist_too_far():
    for n, d, ok in ((1, 1, True), (1, 2, False), (5, 5, True), (5, 6, False),
                     (32767, 32768, False), (32768, 32768, True), (40000, 32768, True),
                     (100, 101, False), (0, 1, False)):
        prefix, s, off = _match_stream(n, d)
        r = inflate(s, Fmt.RAW)
        if ok:
            want = prefix + bytes((prefix + prefix[-d:] * 3)[n - d + j] for j in range(3))
            assert _stop(r) == (Status.OK, Err.NONE, 0)
            assert r.output == want and zlib.decompress(s, -15) == want
        else:
            assert _stop(r) == (Status.DATA_ERR, Err.DIST_TOO_FAR, off)
            assert r.output == prefix and r.bytes_consumed == off // 8


def test_overlapping_copies():
    for d in range(1, 16):
        data = casegen.overlaps(d, 4000)
        for fmt in (Fmt.RAW, Fmt.GZIP):
            stream = zstream(data, fmt, 9, zlib.Z_FIXED)
            _ok(inflate(stream, fmt), data, stream, fmt)
        pat = bytes(range(1, d + 1))
        data = pat * (1000 // d + 2)
        stream = zstream(data, Fmt.RAW, 9, zlib.Z_RLE if d == 1 else zlib.Z_FIXED)
        _ok(inflate(stream, Fmt.RAW, allow_dynamic=True), data, stream, Fmt.RAW)


# ------------------------------------------------------------------------------------------------
# Truncation and capacity
# ------------------------------------------------------------------------------------------------
@pytest.mark.parametrize("fmt", [Fmt.RAW, Fmt.ZLIB, Fmt.GZIP], ids=lambda f: f.name)
def test_truncated_every_length(fmt):
    data = casegen.text(5, 600) + bytes(300)
    for stream in (zstream(data, fmt, 6, zlib.Z_FIXED), zstream(data, fmt, 0)):
        for n in range(len(stream)):
            r = inflate(stream[:n], fmt)
            assert _stop(r) == (Status.DATA_ERR, Err.TRUNCATED, 8 * n), n
            assert r.bytes_consumed == n
            assert data.startswith(r.output)
            want = zlib.adler32(r.output) if fmt == Fmt.ZLIB else zlib.crc32(r.output)
            assert r.checksum == want


def test_truncated_stored_payload_keeps_bytes():
    s = b"\x01\x05\x00\xfa\xff" + b"abc"
    r = inflate(s, Fmt.RAW)
    assert _stop(r) == (Status.DATA_ERR, Err.TRUNCATED, 64) and r.output == b"abc"


def test_output_capacity():
    data = casegen.mixed(6, 20000)
    for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
        for stream in (zstream(data, fmt, 6, zlib.Z_FIXED), zstream(data, fmt, 0)):
            for cap in (0, 1, 999, len(data) - 1):
                r = inflate(stream, fmt, dst_cap=cap)
                assert _stop(r) == (Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, 0)
                assert r.output == data[:cap] and r.bytes_produced == cap
            for cap in (len(data), len(data) + 1):
                _ok(inflate(stream, fmt, dst_cap=cap), data, stream, fmt)


# ------------------------------------------------------------------------------------------------
# Jobs
# ------------------------------------------------------------------------------------------------
class _Mem:
    def __init__(self):
        self.m = {}

    def write(self, addr, data):
        for i, b in enumerate(data):
            self.m[addr + i] = b

    def read(self, addr, n):
        return bytes(self.m.get(addr + i, 0) for i in range(n))


def test_decompress_job_and_flags():
    cfg = Config.server()
    data = casegen.text(1, 5000)
    stream = zstream(data, Fmt.GZIP, 6, zlib.Z_FIXED)
    mem = _Mem()
    mem.write(0x1000, stream)
    d = Descriptor.decompress(0x1000, len(stream), 0x8000, 10000, 0x9000, fmt=Fmt.GZIP)
    r = expected_result(d, mem.read, cfg)
    assert (r.status, r.output, r.bytes_consumed) == (Status.OK, data, len(stream))
    for first, last in ((0, 1), (1, 0), (0, 0)):
        r = expected_result(d.copy(flag_first=first, flag_last=last), mem.read, cfg)
        assert (r.status, r.err, r.bytes_produced) == (Status.UNSUPPORTED, Err.UNSUP_STATEFUL, 0)
    r = expected_result(d.copy(dst_cap=100), mem.read, cfg)
    assert (r.status, r.bytes_produced, r.output) == (Status.OUTPUT_OVERFLOW, 100, data[:100])


def test_compress_job_results():
    cfg = Config.bringup()
    data = casegen.text(2, 3000)
    mem = _Mem()
    mem.write(0x100, data)
    d = Descriptor.compress(0x100, len(data), 0x4000, 8000, 0x9000, fmt=Fmt.ZLIB)
    r = expected_result(d, mem.read, cfg)
    assert r.status == Status.OK and zlib.decompress(r.output) == data
    assert r.bytes_consumed == len(data) and r.bytes_produced == len(r.output)
    assert r.checksum == zlib.adler32(data)
    full = r.output
    r = expected_result(d.copy(dst_cap=len(full) - 1), mem.read, cfg)
    assert (r.status, r.err, r.bytes_produced) == (Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL,
                                                   len(full) - 1)
    assert r.output == full[:-1]
    r = expected_result(d.copy(dst_cap=len(full)), mem.read, cfg)
    assert r.status == Status.OK
    for huff in (1, 2):
        r = expected_result(d.copy(huff=huff), mem.read, cfg)
        assert (r.status, r.err, r.bytes_consumed, r.bytes_produced, r.output) == (
            Status.UNSUPPORTED, Err.UNSUP_HUFF, 0, 0, b"")
    r = expected_result(d.copy(level=3), mem.read, cfg)
    assert (r.status, r.err) == (Status.INVALID_DESC, Err.BAD_LEVEL)
    r = expected_result(Descriptor.nop(0x9000), mem.read, cfg)
    assert (r.status, r.err, r.bytes_consumed, r.bytes_produced, r.checksum) == (
        Status.OK, Err.NONE, 0, 0, 0)
    # lanes and prime do not change the output in this release.
    for lanes, prime in ((1, 0), (2, 4096), (4, 32768)):
        r = expected_result(d.copy(lanes=lanes, prime=prime), mem.read, cfg)
        assert r.output == full
    # gzip / raw checksum is CRC-32.
    r = expected_result(d.copy(fmt=Fmt.RAW), mem.read, cfg)
    assert r.checksum == zlib.crc32(data) and zlib.decompress(r.output, -15) == data


def test_gather_source():
    from ampmodel.gather import pack_gather_list
    from ampmodel.job import ModelUndefined
    cfg = Config.server()
    data = casegen.binary(4, 1000)
    mem = _Mem()
    parts = [(0x10003, 100), (0x20000, 0), (0x30011, 899), (0x40000, 1)]
    off = 0
    for a, n in parts:
        mem.write(a, data[off:off + n])
        off += n
    mem.write(0x5000, pack_gather_list(parts))
    d = Descriptor.compress(0x5000, 1000, 0x80000, 4000, 0x9000, flag_gather=1, gather_cnt=4)
    r = expected_result(d, mem.read, cfg)
    assert zlib.decompress(r.output, -15) == data and r.bytes_consumed == 1000
    with pytest.raises(ModelUndefined):
        expected_result(d.copy(src_len=999), mem.read, cfg)


def test_checksum_helpers():
    assert framing.checksum(Fmt.ZLIB, b"") == 1 and framing.checksum(Fmt.GZIP, b"") == 0
