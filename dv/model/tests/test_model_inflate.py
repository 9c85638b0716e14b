"""Self-tests of the inflate model: Python zlib streams (levels, strategies, formats), gzip
optional fields built by hand, and hand-made error streams."""

import random
import struct
import zlib

import casegen
import inflate_dynamic as D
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
            _ok(inflate(stream + tail, fmt), data, stream, fmt)
            _ok(inflate(stream, fmt), data, stream, fmt)


@pytest.mark.parametrize("fmt", [Fmt.RAW, Fmt.ZLIB, Fmt.GZIP], ids=lambda f: f.name)
def test_fixed_and_stored_streams(fmt):
    data = casegen.mixed(9, 100000)
    for level in range(10):
        stream = zstream(data, fmt, level, zlib.Z_FIXED)
        _ok(inflate(stream, fmt), data, stream, fmt)
    stream = zstream(data, fmt, 0)
    _ok(inflate(stream, fmt), data, stream, fmt)


@pytest.mark.parametrize("fmt", [Fmt.RAW, Fmt.ZLIB, Fmt.GZIP], ids=lambda f: f.name)
def test_zlib_memlevels_and_small_windows(fmt):
    """Small memLevel gives short blocks (a block per 2^(memLevel+6) symbols), small windows
    short distances; every strategy."""
    data = casegen.mixed(4, 60000)
    wb = {Fmt.RAW: -1, Fmt.ZLIB: 1, Fmt.GZIP: 1}[fmt]
    for wbits in (9, 10, 12, 15):
        for memlevel in (1, 2, 9):
            for strategy in sorted(STRATEGIES):
                w = wb * wbits + (16 if fmt == Fmt.GZIP else 0)
                c = zlib.compressobj(6, zlib.DEFLATED, w, memlevel, STRATEGIES[strategy])
                stream = c.compress(data) + c.flush()
                _ok(inflate(stream, fmt), data, stream, fmt)


def test_first_block_dynamic_with_offsets():
    """zlib's level-6 text is dynamic from the first block; the same block after a stored block
    and after a fixed block that ends off a byte boundary."""
    data = casegen.text(3, 20000)
    for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
        stream = zstream(data, fmt, 6)
        _ok(inflate(stream, fmt), data, stream, fmt)
    dyn = zstream(data, Fmt.RAW, 6)
    for k in range(1, 9):
        bw = BitWriter()
        write_fixed_block(bw, [("L", 65 + j) for j in range(k)], final=False)
        pre = bytes(65 + j for j in range(k))
        nbits = bw.bit_count
        bw.align()
        w = D.BitOut().append_stream(bw.getvalue(), nbits).append_stream(dyn)
        s = w.value()
        assert D.zlib_ok(s, pre + data)
        r = inflate(s, Fmt.RAW)
        assert (r.status, r.output) == (Status.OK, pre + data)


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
        Status.DATA_ERR, Err.DICT_MISSING, 16, 2)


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
    # Without a record in memory (zeros at ctx_addr) a continuing job is refused.
    for first, last in ((0, 1), (0, 0)):
        r = expected_result(d.copy(flag_first=first, flag_last=last, ctx_addr=0x20000),
                            mem.read, cfg)
        assert (r.status, r.err, r.bytes_produced, r.bytes_consumed) == (
            Status.UNSUPPORTED, Err.UNSUP_STATEFUL, 0, 0)
    # A stream over three jobs through the model's context store, then through memory.
    from ampmodel.decompress import ContextStore
    store = ContextStore()
    cuts = [0, 1000, 1001, len(stream)]
    outs = b""
    for k in range(3):
        mem.write(0x40000 + cuts[k], stream[cuts[k]:cuts[k + 1]])
        dk = Descriptor.decompress(0x40000 + cuts[k], cuts[k + 1] - cuts[k], 0x8000, 10000,
                                   0x9000, fmt=Fmt.GZIP, first=int(k == 0), last=int(k == 2),
                                   ctx_addr=0x20000)
        r = expected_result(dk, mem.read, cfg, streams=store)
        assert r.status == Status.OK and (r.ctx_record is None) == (k == 2)
        outs += r.output
        r2 = expected_result(dk, mem.read, cfg)  # the record read from memory instead
        if k == 0:
            assert r2.ctx_record == r.ctx_record
        if r.ctx_record is not None:
            mem.write(0x20000, r.ctx_record)
    assert outs == data and r.checksum == zlib.crc32(data)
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
        assert r.status == Status.OK and zlib.decompress(r.output) == data
        assert inflate(r.output, Fmt.ZLIB).output == data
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


# ------------------------------------------------------------------------------------------------
# Dynamic blocks built bit by bit (dv/tests/cases/inflate_dynamic.py), checked with zlib
# ------------------------------------------------------------------------------------------------
def _dyn_ok(s, plain, fmt=Fmt.RAW):
    assert D.zlib_ok(s, plain, fmt.name.lower()), "stimulus is not a valid stream"
    _ok(inflate(s, fmt), plain, s, fmt)


def test_dynamic_writer_random_tables():
    rng = random.Random(7)
    for t in range(60):
        lit = D.random_complete_lengths(rng, 286, rng.randint(2, 286), must=(256,),
                                        deep=t % 3 == 0)
        nd = rng.randint(1, 30)
        dist = D.random_complete_lengths(rng, 30, nd, deep=t % 4 == 0)
        dsyms = [s for s in range(30) if dist[s]]
        lsyms = [s for s in range(286) if lit[s] and s != 256]
        items, made = [], 0
        for _ in range(rng.randint(0, 400)):
            s = rng.choice(lsyms) if lsyms else None
            if s is None:
                break
            if s < 256:
                items.append(("L", s))
                made += 1
                continue
            base = D.LEN_BASE[s - 257]
            ln = base + rng.randrange(1 << D.LEN_EXTRA[s - 257])
            if s == 284:
                ln = min(ln, 257)  # 258 is symbol 285
            ds = rng.choice(dsyms)
            d = D.DIST_BASE[ds] + rng.randrange(1 << D.DIST_EXTRA[ds])
            if d > made:
                continue
            items.append(("M", min(ln, 258), d))
            made += min(ln, 258)
        out = D.BitOut()
        D.DynBlock(items, lit_lens=lit, dist_lens=dist, split_runs=t % 2 == 0).write(
            out, final=True)
        _dyn_ok(out.value(), D.plain_of(items))


def test_dynamic_edge_tables():
    rng = random.Random(8)
    data = casegen.text(11, 3000)
    items = D.items_from_data(rng, data)
    # 15-bit literal/length codes (Fibonacci-like counts), code-length code up to 7 bits.
    fib = [1, 1]
    while len(fib) < 40:
        fib.append(fib[-1] + fib[-2])
    lf, df = D.item_freqs(items)
    syms = [s for s in range(286) if lf[s]]
    for k, s in enumerate(syms[:40]):
        lf[s] = fib[k]
    blk = D.DynBlock(items, lit_lens=D.limited_lengths(lf, 15))
    assert max(blk.lit_lens) == 15
    out = D.BitOut()
    blk.write(out, final=True)
    _dyn_ok(out.value(), data)
    # One distance code (a single one-bit code, incomplete as RFC 1951 allows).
    lits = [("L", b) for b in b"abcabcabc"] + [("M", 10, 3), ("M", 20, 3)]
    blk = D.DynBlock(lits)
    assert sum(1 for n in blk.dist_lens if n) == 1 and max(blk.dist_lens) == 1
    out = D.BitOut()
    blk.write(out, final=True)
    _dyn_ok(out.value(), D.plain_of(lits))
    # No distance code at all (literals only, HDIST = 0 with a zero length).
    lits = [("L", b) for b in b"only literals here"]
    blk = D.DynBlock(lits, dist_lens=[0])
    out = D.BitOut()
    blk.write(out, final=True)
    _dyn_ok(out.value(), D.plain_of(lits))
    # Only end of block: a single one-bit literal/length code, an empty block.
    out = D.BitOut()
    D.DynBlock([], dist_lens=[0]).write(out, final=False)
    D.DynBlock(lits, dist_lens=[0]).write(out, final=True)
    _dyn_ok(out.value(), D.plain_of(lits))
    # Largest header: HLIT 286, HDIST 30, HCLEN 19, every length present.
    lit = D.random_complete_lengths(rng, 286, 286, must=(256,))
    dist = D.random_complete_lengths(rng, 30, 30)
    items = [("L", b) for b in data[:200]] + [("M", 258, 100), ("M", 3, 32)]
    blk = D.DynBlock(items, lit_lens=lit, dist_lens=dist, hclen=19)
    out = D.BitOut()
    blk.write(out, final=True)
    _dyn_ok(out.value(), D.plain_of(items))
    # A repeat (16) and a zero run (17) that cross from the literal/length lengths into the
    # distance lengths.
    lit = [0] * 259
    for sym in (0x41, 0x42, 0x43, 256, 257, 258):
        lit[sym] = 3
    lit[0x44] = 2  # 6 x 1/8 + 1/4: complete
    for dist in ([3] * 8, [0, 0, 0, 0] + [3] * 8):
        items = [("L", 0x41), ("L", 0x42), ("M", 4, 2), ("M", 3, 1)]
        if dist[0] == 0:
            # Symbols 262 and 263 (lengths 9 and 10) instead of 257 and 258, three unused
            # symbols after them, so that zeros end the literal/length lengths.
            use_lit = lit[:]
            use_lit[257] = 0
            use_lit[258] = 0
            use_lit += [0, 0, 0, 3, 3, 0, 0, 0]
            items = [("L", b) for b in b"ABCDA"] + [("M", 8, 5), ("M", 9, 9)]
        else:
            use_lit = lit
        blk = D.DynBlock(items, lit_lens=use_lit, dist_lens=dist)
        n = 0
        crossing = False
        for sym, ev in blk.cl_syms:
            rep = {16: 3 + ev, 17: 3 + ev, 18: 11 + ev}.get(sym, 1)
            if sym >= 16 and n < len(use_lit) < n + rep:
                crossing = True
            n += rep
        assert crossing, blk.cl_syms
        out = D.BitOut()
        blk.write(out, final=True)
        _dyn_ok(out.value(), D.plain_of(items))
    # Many short blocks: one to three items each, alternating kinds.
    out = D.BitOut()
    plain = bytearray()
    for k in range(200):
        items = [("L", rng.getrandbits(8)) for _ in range(rng.randint(1, 3))]
        if plain and k % 3 == 0:
            items.append(("M", 3 + k % 50, rng.randint(1, len(plain))))
        p = D.plain_of(items, bytes(plain))
        if k % 7 == 3:
            D.stored(out, p[:0] + bytes(items[0][1:2]))
            p = bytes(items[0][1:2])
        elif k % 7 == 5:
            D.DynBlock(items).write(out)
        else:
            D.DynBlock(items, split_runs=True).write(out)
        plain += p
    D.DynBlock([("L", 1)]).write(out, final=True)
    plain += b"\x01"
    _dyn_ok(out.value(), bytes(plain))
    _dyn_ok(D.frame(out.value(), bytes(plain), "zlib"), bytes(plain), Fmt.ZLIB)
    _dyn_ok(D.frame(out.value(), bytes(plain), "gzip"), bytes(plain), Fmt.GZIP)


def test_dynamic_writer_long_streams():
    rng = random.Random(9)
    for kind in sorted(casegen.KINDS):
        data = casegen.KINDS[kind](12, 40000)
        for bb in (500, 16384):
            _dyn_ok(D.dynamic_stream(rng, data, block_bytes=bb), data)


def test_dynamic_header_faults():
    """Every faulty dynamic block of the case list: the model's error and bit offset are the
    writer's (decompression semantics page, dynamic block header), zlib rejects the stream,
    and the bytes before the fault are the output; in zlib and gzip frames the offsets move
    by the header's bits."""
    seen = set()
    for name, raw, err, off, plain in D.dynamic_fault_cases():
        assert D.zlib_rejects(raw), name
        for fmt, hdr in ((Fmt.RAW, 0), (Fmt.ZLIB, 16), (Fmt.GZIP, 80)):
            s = D.frame(raw, plain, fmt.name.lower())
            r = inflate(s, fmt)
            assert _stop(r) == (Status.DATA_ERR, Err[err], off + hdr), name
            assert r.output == plain and r.bytes_produced == len(plain), name
            assert r.bytes_consumed == (off + hdr) // 8, name
            want = zlib.adler32(plain) if fmt == Fmt.ZLIB else zlib.crc32(plain)
            assert r.checksum == want, name
        seen.add(err)
    assert seen == {"BAD_CODE_LENGTHS", "OVERSUBSCRIBED", "INCOMPLETE_CODE", "BAD_LITLEN_SYM",
                    "BAD_DIST_SYM", "DIST_TOO_FAR"}


def test_dynamic_header_truncated():
    """A dynamic block cut at every bit of its header: TRUNCATED at the end of the source."""
    rng = random.Random(3)
    data = casegen.text(5, 300)
    out = D.BitOut()
    D.DynBlock(D.items_from_data(rng, data)).write(out, final=True)
    s = out.value()
    for n in range(len(s)):
        r = inflate(s[:n], Fmt.RAW)
        assert _stop(r) == (Status.DATA_ERR, Err.TRUNCATED, 8 * n), n
        assert data.startswith(r.output)


# ------------------------------------------------------------------------------------------------
# Stateful jobs (decompression semantics page, stateful jobs; formats page, context record)
# ------------------------------------------------------------------------------------------------
from ampmodel import inflate_ctx as CTX  # noqa: E402
from ampmodel.inflate_stream import inflate_job, inflate_split, parse  # noqa: E402


def _zlib_pieces(stream, fmt, cuts):
    """Python zlib's output after each piece (the independent implementation)."""
    d = zlib.decompressobj(WBITS[fmt])
    b = [0] + sorted(cuts) + [len(stream)]
    return [d.decompress(stream[b[k]:b[k + 1]]) for k in range(len(b) - 1)]


def _check_split(stream, fmt, plain, cuts, what=""):
    jobs = inflate_split(stream, fmt, cuts)
    b = [0] + sorted(cuts) + [len(stream)]
    assert len(jobs) == len(b) - 1, what
    zl = _zlib_pieces(stream, fmt, cuts)
    produced = b""
    for k, ((r, rec), z) in enumerate(zip(jobs, zl)):
        last = k == len(jobs) - 1
        assert (r.status, r.err, r.err_bit_offset) == (Status.OK, Err.NONE, 0), (what, k)
        assert r.output == z, (what, k, "job output differs from zlib's for the same bytes")
        produced += r.output
        want = zlib.adler32(produced) if fmt == Fmt.ZLIB else zlib.crc32(produced)
        assert r.checksum == want, (what, k)
        n = b[k + 1] - b[k]
        assert r.bytes_consumed <= n
        if last:
            assert rec is None
        else:
            assert rec is not None
            f = CTX.record_fields(rec)
            assert f["magic"] == CTX.MAGIC and f["version"] == 1 and f["fmt"] == fmt
            assert f["in_total"] == b[k + 1] and f["out_total"] == len(produced)
            assert f["residue_cnt"] < 32 and f["residue"] >> f["residue_cnt"] == 0
            assert f["crc32"] == zlib.crc32(produced)
            assert f["adler32"] == zlib.adler32(produced)
            assert len(rec) == 0x200 + min(len(produced), 32768)
            assert rec[0x200:] == produced[-32768:] if produced else rec[0x200:] == b""
            assert CTX.unpack(rec, fmt).pack() == rec
            for name, off, size in CTX.FIELD_SPANS:
                if name.startswith("reserved"):
                    assert rec[off:off + size] == bytes(size), (what, k, name)
    assert produced == plain, what
    assert sum(r.bytes_consumed for r, _ in jobs) == len(stream), what
    return jobs


def _streams():
    rng = random.Random(21)
    out = []
    for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
        for level, strategy in ((6, "default"), (9, "filtered"), (1, "huffman_only"),
                                (4, "rle"), (6, "fixed"), (0, "default")):
            data = casegen.mixed(level * 3 + len(strategy), 30000)
            out.append((f"zlib{level}/{strategy}/{fmt.name}", fmt,
                        zstream(data, fmt, level, STRATEGIES[strategy]), data))
        data = casegen.text(2, 20000)
        raw = D.dynamic_stream(rng, data, block_bytes=700)
        out.append((f"dynwriter/{fmt.name}", fmt, D.frame(raw, data, fmt.name.lower()), data))
    data = casegen.text(8, 3000)
    hdr = gzip_member(data, 0x1E, extra=b"XY\x03\x00abc" + bytes(300), name=b"name.txt",
                      comment=b"comment", body=zstream(data, Fmt.RAW, 6))[0]
    out.append(("gzip/all_fields", Fmt.GZIP, hdr, data))
    return out


def test_stateful_random_splits():
    rng = random.Random(5)
    for name, fmt, s, data in _streams():
        for njobs in (2, 3, 7, 20):
            cuts = sorted(rng.sample(range(0, len(s) + 1), njobs - 1))
            _check_split(s, fmt, data, cuts, f"{name}/{cuts}")


def test_stateful_every_byte_and_phases():
    """Small streams cut in two at every byte (and into one-byte jobs): the same output and
    totals as one job, and every phase of the record is met."""
    rng = random.Random(6)
    phases = set()
    hdr_states = set()
    small = casegen.text(9, 400)
    raw = bytearray()
    w = D.BitOut()
    D.stored(w, small[:50])
    D.DynBlock(D.items_from_data(rng, small[50:300])).write(w)
    from ampmodel.bitstream import FIXED_LITLEN  # noqa: F401 (fixed block below)
    D.DynBlock(D.items_from_data(rng, small[300:]), split_runs=True).write(w, final=True)
    raw = w.value()
    streams = [(Fmt.RAW, raw)]
    streams.append((Fmt.ZLIB, D.frame(raw, small, "zlib")))
    streams.append((Fmt.GZIP, gzip_member(small, 0x1F, extra=b"ab", name=b"n", comment=b"c",
                                          body=raw)[0]))
    streams.append((Fmt.GZIP, zstream(small, Fmt.GZIP, 9, zlib.Z_FIXED)))
    for fmt, s in streams:
        for cut in range(len(s) + 1):
            jobs = _check_split(s, fmt, small, [cut], f"{fmt.name}/cut {cut}")
            rec = jobs[0][1]
            phases.add(rec[6])
            hdr_states.add(rec[0x29])
        jobs = _check_split(s, fmt, small, list(range(1, len(s))), f"{fmt.name}/bytes")
        for _, rec in jobs[:-1]:
            phases.add(rec[6])
            hdr_states.add(rec[0x29])
    assert phases == set(range(10)), sorted(phases)
    assert hdr_states == {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 16, 17, 18}, sorted(hdr_states)


def test_split_points_from_the_parse():
    """Cuts chosen from the model's parse: inside a stream header, inside LEN/NLEN and the
    payload of a stored block, between a length code and its distance code (flags bit 2 with
    pend_len in the record), inside the code lengths of a dynamic header."""
    rng = random.Random(7)
    data = casegen.mixed(3, 50000)
    for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
        s = zstream(data, fmt, 6)
        s2 = zstream(data, fmt, 1)
        for stream in (s, s2, zstream(data, fmt, 0)):
            fields = parse(stream, fmt)
            cuts = set()
            kinds = {}
            for name, a, e in fields:
                kinds.setdefault(name, []).append((a, e))
            for name in ("zlib_header", "ID2", "FLG", "MTIME_XFL_OS", "LEN_NLEN",
                         "stored_byte", "cl_len", "cl_sym", "HLIT_HDIST_HCLEN", "adler32",
                         "crc32", "isize"):
                for a, e in rng.sample(kinds.get(name, []), min(3, len(kinds.get(name, [])))):
                    cuts.add((a + e) // 16)  # a byte inside or at the field
            # Between a length and its distance: the byte after the length field's last bit
            # when the distance field starts in a later byte.
            pairs = [(a, e) for (n1, a, e), (n2, a2, e2) in zip(fields, fields[1:])
                     if n1 == "length" and n2 == "dist" and e2 > ((e + 7) & ~7)]
            for a, e in rng.sample(pairs, min(5, len(pairs))):
                cuts.add((e + 7) // 8)
            cuts = sorted(c for c in cuts if 0 < c < len(stream))
            jobs = _check_split(stream, fmt, data, cuts, f"{fmt.name} parse cuts")
            if pairs:
                assert any(rec is not None and rec[7] & CTX.FLAG_PEND_LEN and
                           3 <= int.from_bytes(rec[0x2C:0x2E], "little") <= 258
                           for _, rec in jobs), "no cut between a length and its distance"


def test_stateful_errors_across_jobs():
    rng = random.Random(8)
    # A distance into the previous job's output is allowed; one beyond the stream's output is
    # DIST_TOO_FAR at its distance symbol, counted from the stream's first bit.
    hist = rng.randbytes(1000)
    w = D.BitOut()
    D.stored(w, hist)
    D.DynBlock([("M", 10, 1000), ("M", 3, 1011)]).write(w, final=True)
    s = w.value()
    far = w.where("dist1")
    cut = 1005  # after the stored block
    r0 = inflate(s, Fmt.RAW)
    assert _stop(r0) == (Status.DATA_ERR, Err.DIST_TOO_FAR, far)
    for cuts in ([cut], [500, cut], [cut, cut + 2], [far // 8], [far // 8 + 1]):
        jobs = inflate_split(s, Fmt.RAW, cuts)
        r, rec = jobs[-1]
        assert _stop(r) == (Status.DATA_ERR, Err.DIST_TOO_FAR, far), cuts
        assert rec is None
        b = sorted(cuts)[len(jobs) - 2] if len(jobs) > 1 else 0
        assert r.bytes_consumed == max(0, far // 8 - b), cuts
        assert b"".join(j[0].output for j in jobs) == r0.output
        assert r.checksum == zlib.crc32(r0.output)
    # A fault of every kind, the stream cut at every byte of the faulty block: the same error
    # and offset, in the job that holds the fault's last bit, with bytes_consumed counted from
    # that job's first byte (0 when the field began in an earlier job).
    for name, raw, err, off, plain in D.dynamic_fault_cases(prefixes=(3,))[::2]:
        for c in range(1, len(raw)):
            jobs = inflate_split(raw, Fmt.RAW, [c])
            r, rec = jobs[-1]
            assert _stop(r) == (Status.DATA_ERR, Err[err], off), (name, c)
            assert b"".join(j[0].output for j in jobs) == plain, (name, c)
            b = c if len(jobs) == 2 else 0
            assert r.bytes_consumed == max(0, off // 8 - b), (name, c)
    # Trailer mismatches checked against the whole stream's output, in the job that reads the
    # field's last byte.
    data = casegen.text(4, 5000)
    for fmt, k in ((Fmt.ZLIB, 4), (Fmt.GZIP, 8), (Fmt.GZIP, 4)):
        s = bytearray(zstream(data, fmt, 6))
        s[len(s) - k] ^= 1
        err = Err.ISIZE_MISMATCH if (fmt, k) == (Fmt.GZIP, 4) else Err.CHECKSUM_MISMATCH
        for cuts in ([len(s) - 6], [len(s) - k + 2], [100, 2000, len(s) - 1]):
            jobs = inflate_split(bytes(s), fmt, cuts)
            assert _stop(jobs[-1][0]) == (Status.DATA_ERR, err, 8 * (len(s) - k)), cuts
            assert b"".join(j[0].output for j in jobs) == data


def test_stream_end_inside_a_job_and_later_jobs():
    data = casegen.text(6, 3000)
    s = zstream(data, Fmt.GZIP, 6)
    tail = b"after the stream"
    r1, rec1 = inflate_job(s + tail, Fmt.GZIP, first=True, last=False)
    assert (r1.status, r1.bytes_consumed, r1.output) == (Status.OK, len(s), data)
    assert rec1[6] == CTX.END and rec1[0x28] == 0
    r2, rec2 = inflate_job(b"more bytes", Fmt.GZIP, first=False, last=False, record=rec1)
    assert (r2.status, r2.bytes_consumed, r2.bytes_produced) == (Status.OK, 0, 0)
    assert r2.checksum == zlib.crc32(data)
    f = CTX.record_fields(rec2)
    assert f["phase"] == CTX.END and f["in_total"] == len(s) + len(tail) + 10
    r3, rec3 = inflate_job(b"", Fmt.GZIP, first=False, last=True, record=rec2)
    assert (r3.status, r3.bytes_consumed, r3.bytes_produced, rec3) == (Status.OK, 0, 0, None)


def test_truncated_last_job_and_capacity():
    data = casegen.text(7, 4000)
    s = zstream(data, Fmt.ZLIB, 6)
    jobs = inflate_split(s[:-3], Fmt.ZLIB, [100, 1000])
    r = jobs[-1][0]
    assert _stop(r) == (Status.DATA_ERR, Err.TRUNCATED, 8 * (len(s) - 3))
    assert r.bytes_consumed == len(s) - 3 - 1000
    # A zlib header cut after its first byte: CM/CINFO checked in the last job only.
    r1, rec = inflate_job(b"\x79", Fmt.ZLIB, first=True, last=False)
    assert r1.status == Status.OK and rec[0x28] == 8 and rec[0x20] == 0x79
    r2, _ = inflate_job(b"", Fmt.ZLIB, first=False, last=True, record=rec)
    assert _stop(r2) == (Status.DATA_ERR, Err.BAD_ZLIB_HDR, 0) and r2.bytes_consumed == 0
    r2, _ = inflate_job(b"", Fmt.ZLIB, first=True, last=True)
    assert _stop(r2) == (Status.DATA_ERR, Err.TRUNCATED, 0)
    # dst_cap limits each job's output; an overflowing job saves nothing.
    h = len(s) // 2
    r1, rec = inflate_job(s[:h], Fmt.ZLIB, first=True, last=False)
    n = len(r1.output)
    assert 0 < n < len(data)
    r2, rec2 = inflate_job(s[h:], Fmt.ZLIB, dst_cap=len(data) - n - 1, first=False, last=True,
                           record=rec)
    assert (r2.status, r2.err, r2.bytes_produced) == (Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL,
                                                     len(data) - n - 1)
    assert r2.output == data[n:-1]
    r2, rec2 = inflate_job(s[h:], Fmt.ZLIB, dst_cap=10, first=False, last=False,
                           record=rec)
    assert r2.status == Status.OUTPUT_OVERFLOW and rec2 is None


def test_restore_checks():
    data = casegen.text(1, 2000)
    s = zstream(data, Fmt.ZLIB, 6)
    _, rec = inflate_job(s[:500], Fmt.ZLIB, first=True, last=False)
    for off, val in ((0, 0x42), (3, 0), (4, 2), (5, 0), (6, 10), (6, 0xFF)):
        bad = bytearray(rec)
        bad[off] = val
        r, saved = inflate_job(s[500:], Fmt.ZLIB, first=False, last=True, record=bytes(bad))
        assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed, r.bytes_produced,
                saved) == (Status.UNSUPPORTED, Err.UNSUP_STATEFUL, 0, 0, 0, None), off
    # The record names the job's format: the same record with another fmt is refused.
    r, _ = inflate_job(s[500:], Fmt.GZIP, first=False, last=True, record=rec)
    assert (r.status, r.err) == (Status.UNSUPPORTED, Err.UNSUP_STATEFUL)
    # Reserved bytes are not checked; bits 63:48 of the totals are ignored.
    ok = bytearray(rec)
    ok[0x44] = 0x55
    ok[0x0F] = 0x12
    ok[0x17] = 0x34
    r, _ = inflate_job(s[500:], Fmt.ZLIB, first=False, last=True, record=bytes(ok))
    assert r.status == Status.OK and inflate_job(s[:500], Fmt.ZLIB, last=False)[0].output + \
        r.output == data
