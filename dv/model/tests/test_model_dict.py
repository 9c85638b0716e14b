"""Self-tests of the model's preset dictionaries (formats page, "Preset dictionaries"; descriptor
validation checks 2, 3, 10 and 11; error codes BAD_DICT, DICT_GZIP, DICT_MISSING,
DICT_MISMATCH).

Independent implementation: Python's zlib with ``zdict``. The model's compressed output with a
dictionary D must inflate with ``zlib.decompressobj(zdict=D)`` (raw: wbits -15, zlib: 15) to
its source, and the model's inflate of ``zlib.compressobj(zdict=D)`` output must give the
plain bytes. Hand cases: the match at the window's distance into D (32768 on the server
configuration, with length 258), D of 1 byte and of 32768 bytes, a later segment's prime that
reaches into D's tail, a distance beyond output plus D (DIST_TOO_FAR), DICTID errors at bit 16,
FDICT clear with D, stateful streams that start with D (the context record's ``dict_len``
and ``dict_id``, a first job cut inside DICTID or before FLG).
"""

import random
import zlib

import pytest

import casegen
import dict_cases as dc
from ampmodel import compress, framing
from ampmodel.codes import DICT_MAX, Err, Fmt, Huff, Level, Opcode, Status
from ampmodel.config import Config
from ampmodel.decompress import ContextStore
from ampmodel.descriptor import Descriptor
from ampmodel.inflate_stream import inflate_job, inflate_split
from ampmodel.job import compress_detail, dict_primes, expected_result, segment_plan

CFGS = [Config.server(), Config.bringup()]
INV = Status.INVALID_DESC


def _mem(regions):
    """read_mem over {address: bytes} regions."""
    def read(addr, n):
        for base, data in regions.items():
            if base <= addr and addr + n <= base + len(data):
                return data[addr - base:addr - base + n]
        raise AssertionError(f"read {addr:#x}+{n} outside the regions")
    return read


def _compress_job(cfg, src, d, fmt=Fmt.RAW, level=Level.FAST, huff=Huff.FIXED, lanes=1,
                  prime=0):
    desc = Descriptor.compress(src_addr=0x10000, src_len=len(src), dst_addr=1 << 40,
                               dst_cap=1 << 30, cmpl_addr=1 << 41, fmt=fmt, level=level,
                               huff=huff, lanes=lanes, prime=prime, flag_dict=1,
                               dict_len=len(d), dict_addr=0x8000_0003)
    return expected_result(desc, _mem({0x10000: src, 0x8000_0003: d}), cfg)


def _check_stream(res, src, d, fmt):
    assert res.status == Status.OK, (res.status, res.err)
    assert dc.zlib_inflate(res.output, d, fmt) == src
    assert res.checksum == (zlib.adler32(src) if fmt == Fmt.ZLIB else zlib.crc32(src))
    assert res.bytes_consumed == len(src)
    assert res.bytes_produced == len(res.output)


# Descriptor ------------------------------------------------------------------------------------
def test_descriptor_dict_fields_pack():
    d = Descriptor.compress(src_addr=1, src_len=2, dst_addr=3, dst_cap=4, cmpl_addr=5,
                            flag_dict=1, dict_len=0x8000, dict_addr=0x0000_1234_5678_9ABC)
    b = d.pack()
    assert int.from_bytes(b[0:4], "little") >> 20 & 1 == 1
    assert b[54:56] == (0x8000).to_bytes(2, "little")
    assert b[56:64] == (0x1234_5678_9ABC).to_bytes(8, "little")
    assert Descriptor.unpack(b) == d
    # The reserved bits of word 0 are 31:21 (amp_pkg desc_ctrl_t).
    assert int.from_bytes(d.copy(rsvd_hi=1).pack()[0:4], "little") >> 21 & 1 == 1
    # Bytes 54..63 as one value, as the earlier release's reserved field.
    e = d.copy(rsvd=(0xABCD << 16) | 7)
    assert (e.dict_len, e.dict_addr, e.rsvd) == (7, 0xABCD, (0xABCD << 16) | 7)


@pytest.mark.parametrize("op", [Opcode.COMPRESS, Opcode.DECOMPRESS])
def test_validate_dict_checks(op):
    mk = Descriptor.compress if op == Opcode.COMPRESS else Descriptor.decompress
    base = mk(0x1000, 100, 0x2000, 200, 0x3000, fmt=Fmt.ZLIB)
    ok = (Status.OK, Err.NONE)
    good = base.copy(flag_dict=1, dict_len=1, dict_addr=0x4000)
    assert base.validate() == ok
    assert good.validate() == ok
    assert good.copy(dict_len=DICT_MAX).validate() == ok
    assert good.copy(fmt=Fmt.RAW, dict_addr=(1 << 48) - 1).validate() == ok
    cases = [
        (base.copy(dict_len=1), Err.RSVD_NONZERO),  # dictionary fields without flag_dict
        (base.copy(dict_addr=0x4000), Err.RSVD_NONZERO),
        (base.copy(dict_addr=1 << 63), Err.RSVD_NONZERO),  # reserved, not an address
        (good.copy(rsvd_hi=0x400), Err.RSVD_NONZERO),
        (good.copy(dict_addr=1 << 48), Err.BAD_ADDRESS),
        (good.copy(dict_addr=0xFFFF << 48), Err.BAD_ADDRESS),
        (good.copy(fmt=Fmt.GZIP), Err.DICT_GZIP),
        (good.copy(fmt=Fmt.GZIP, dict_len=0), Err.DICT_GZIP),  # check 10 before check 11
        (good.copy(dict_len=0), Err.BAD_DICT),
        (good.copy(dict_len=DICT_MAX + 1), Err.BAD_DICT),
        (good.copy(dict_len=0xFFFF), Err.BAD_DICT),
        (good.copy(fmt=1, fmt_hi=1), Err.BAD_FORMAT),  # format code 5
        (good.copy(fmt=0, fmt_hi=1), Err.BAD_FORMAT),  # Zstandard: not built (check 4)
        # LZ4: COMPRESS is not built (check 4); DECOMPRESS with a dictionary is check 12
        (good.copy(fmt=3), Err.BAD_FORMAT if op == Opcode.COMPRESS else Err.LZ4_OPTION),
        (good.copy(flag_gather=1, gather_cnt=0, dict_len=0), Err.BAD_GATHER),
        (good.copy(dict_addr=1 << 50, fmt=Fmt.GZIP), Err.BAD_ADDRESS),
    ]
    for d, err in cases:
        assert d.validate() == (INV, err), (d, err)
    first = good.copy(flag_first=0)
    if op == Opcode.DECOMPRESS:
        assert first.validate() == (INV, Err.BAD_DICT)  # a dictionary starts a stream
        assert first.copy(fmt=Fmt.GZIP).validate() == (INV, Err.DICT_GZIP)
    else:
        assert first.validate() == ok  # flag_first is a decompress field
    # A NOP checks its opcode only.
    n = Descriptor.nop(cmpl_addr=0x3000, flag_dict=1, dict_len=0, dict_addr=1 << 63, fmt=2)
    assert n.validate() == ok


# Compress --------------------------------------------------------------------------------------
def test_zlib_header_fdict_dictid():
    cfg = Config.server()
    d = casegen.text(1, 1000)
    for level in (Level.FAST, Level.DEFAULT, Level.BEST):
        h = framing.header(Fmt.ZLIB, cfg, level, d)
        assert len(h) == 6
        assert h[1] & 0x20 and (h[0] * 256 + h[1]) % 31 == 0
        assert h[0] == 0x78 and h[1] >> 6 == {0: 1, 1: 2, 2: 3}[level]
        assert h[2:6] == zlib.adler32(d).to_bytes(4, "big")
    assert framing.header(Fmt.RAW, cfg, Level.FAST, d) == b""
    with pytest.raises(ValueError):
        framing.header(Fmt.GZIP, cfg, Level.FAST, d)


def test_dict_primes_rule():
    # Segment 0 takes all of D; a later segment min(prime, s + dict_len) bytes.
    segs = [(0, 40000, 0), (40000, 40000, 8192), (80000, 50000, 8192)]
    assert dict_primes(segs, 100) == [(0, 40000, 100), (40000, 40000, 8192),
                                      (80000, 50000, 8192)]
    assert dict_primes([(0, 10, 0), (10, 20, 4096)], 50) == [(0, 10, 50), (10, 20, 60)]


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
@pytest.mark.parametrize("fmt", [Fmt.RAW, Fmt.ZLIB])
def test_compress_with_dict_inflates(cfg, fmt):
    """Random D and sources over every level and huff mode; output inflated by zlib with D."""
    rng = random.Random(11 + fmt)
    for i in range(10):
        dlen = rng.choice([1, 2, 3, 7, 100, 1000, 4095, 4096, 4097, 20000, 32768])
        d = dc.dictionary(100 + i, dlen, rng.choice(["text", "binary", "runs"]))
        src = dc.source_from(200 + i, d, rng.choice([0, 1, 5, 300, 3000, 9000]))
        level = (Level.FAST, Level.DEFAULT, Level.BEST)[i % 3]
        huff = (Huff.FIXED, Huff.DYNAMIC, Huff.AUTO)[(i // 3) % 3]
        res = _compress_job(cfg, src, d, fmt, level, huff)
        _check_stream(res, src, d, fmt)
        if fmt == Fmt.ZLIB:
            assert res.output[2:6] == zlib.adler32(d).to_bytes(4, "big")


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_dict_matches_reach_into_d(cfg):
    """A source made of D's bytes compresses to matches reaching into D, and better than the
    same source without D."""
    d = dc.dictionary(5, 3000, "text")
    src = dc.source_from(6, d, 2000, reuse=0.9)
    with_d = _compress_job(cfg, src, d)
    toks = with_d.tokens[0]
    pos = 0
    into_d = 0
    for t in toks:
        if t[0] == "M" and t[2] > pos:
            into_d += 1
        pos += compress.token_bytes(t)
    assert into_d > 10
    plain = Descriptor.compress(src_addr=0, src_len=len(src), dst_addr=1 << 40,
                                dst_cap=1 << 30, cmpl_addr=1 << 41)
    without = expected_result(plain, _mem({0: src}), cfg)
    assert len(with_d.output) < len(without.output)
    _check_stream(with_d, src, d, Fmt.RAW)


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_match_at_window_distance_into_d(cfg):
    """S starts with D's first 258 bytes and D is the window long: the first token is a match
    of length 258 at distance WIN (32768 on the server configuration)."""
    win = cfg.cwin_bytes
    d, src = dc.unique_head(21, win, cfg)
    for level in (Level.FAST, Level.DEFAULT):
        res = _compress_job(cfg, src, d, Fmt.ZLIB, level)
        assert res.tokens[0][0] == ("M", 258, win), res.tokens[0][:3]
        _check_stream(res, src, d, Fmt.ZLIB)
    # One source byte before it: D's first byte is one past the window, no match there.
    src2 = bytes([src[0] ^ 0xFF]) + src
    res = _compress_job(cfg, src2, d)
    assert res.tokens[0][0][0] == "L" and res.tokens[0][1][0] == "L"
    assert all(t[0] == "L" or t[2] <= win for t in res.tokens[0])
    _check_stream(res, src2, d, Fmt.RAW)


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_dict_of_one_byte(cfg):
    d = b"a"
    src = b"aaaaaaaaaaaaaaaaaaaa"
    res = _compress_job(cfg, src, d)
    assert res.tokens[0][0] == ("M", 20, 1)  # the first match reaches D's byte
    _check_stream(res, src, d, Fmt.RAW)
    res = _compress_job(cfg, b"", d, Fmt.ZLIB)
    assert res.output == framing.header(Fmt.ZLIB, cfg, Level.FAST, d) + bytes([3, 0]) + \
        (1).to_bytes(4, "big")
    _check_stream(res, b"", d, Fmt.ZLIB)


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_dict_of_32768_bytes(cfg):
    d = dc.dictionary(31, 32768, "text")
    src = dc.source_from(32, d, 5000)
    for huff in (Huff.FIXED, Huff.DYNAMIC):
        res = _compress_job(cfg, src, d, Fmt.ZLIB, Level.DEFAULT, huff)
        _check_stream(res, src, d, Fmt.ZLIB)
        assert all(t[0] == "L" or t[2] <= cfg.cwin_bytes for t in res.tokens[0])


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_split_job_with_dict(cfg):
    """A job the split rule cuts: segment 0 primed with D, later segments with the source
    before them (their prime is within the source: seg_start >= 32768 >= prime)."""
    d = dc.dictionary(41, 8000, "text")
    src = dc.source_from(42, d, 150000, reuse=0.3)
    for lanes, prime in ((2, 4096), (4, 32768), (0, 8192)):
        segs = segment_plan(len(src), cfg, lanes, prime)
        assert len(segs) > 1
        res = _compress_job(cfg, src, d, Fmt.ZLIB, Level.FAST, Huff.DYNAMIC, lanes, prime)
        assert res.detail.segments == dict_primes(segs, len(d))
        assert res.detail.segments[0][2] == len(d)
        assert all(s[2] == min(prime, cfg.cwin_bytes) for s in res.detail.segments[1:])
        _check_stream(res, src, d, Fmt.ZLIB)


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_prime_reaching_into_d_tail(cfg):
    """A segment list with a later segment at s < prime: its prime is D's last prime - s bytes
    and the source before s; its matches reach into D's tail and never past its prime."""
    d = dc.dictionary(51, 6000, "text")
    src = dc.source_from(52, d, 3000, reuse=0.8)
    s, p = 1000, 4000
    segs = dict_primes([(0, s, 0), (s, len(src) - s, p)], len(d))
    assert segs == [(0, s, len(d)), (s, len(src) - s, p)]
    det = compress_detail(src, cfg, Fmt.RAW, Level.FAST, Huff.FIXED, segs, dictionary=d)
    assert dc.zlib_inflate(det.stream, d, Fmt.RAW) == src
    q = s
    reach = 0
    for t in det.tokens[1]:
        if t[0] == "M":
            assert t[2] <= q - (s - p), (q, t)  # within the prime and the segment
            reach = max(reach, t[2] - q)
        q += compress.token_bytes(t)
    assert reach > 0, "no match of segment 1 reaches into D"
    # The same segment with the prime cut to the source alone finds no match into D.
    det2 = compress_detail(bytes(src), cfg, Fmt.RAW, Level.FAST, Huff.FIXED,
                           [(0, s, 0), (s, len(src) - s, s)])
    q = s
    for t in det2.tokens[1]:
        if t[0] == "M":
            assert t[2] <= q
        q += compress.token_bytes(t)


# Inflate ---------------------------------------------------------------------------------------
@pytest.mark.parametrize("fmt", [Fmt.RAW, Fmt.ZLIB])
def test_inflate_zlib_streams_with_dict(fmt):
    rng = random.Random(61 + fmt)
    for i in range(24):
        dlen = rng.choice([1, 10, 258, 4096, 20000, 32768])
        d = dc.dictionary(300 + i, dlen, rng.choice(["text", "binary", "runs"]))
        plain = dc.source_from(400 + i, d, rng.choice([0, 1, 100, 5000, 40000]))
        level = i % 10
        strategy = dc.strategies()[i % 5]
        stream = dc.zlib_stream(plain, d, fmt, level, strategy)
        r, _ = inflate_job(stream, fmt, dictionary=d)
        assert (r.status, r.err) == (Status.OK, Err.NONE), (i, r.status, r.err)
        assert r.output == plain
        assert r.bytes_consumed == len(stream)
        assert r.checksum == (zlib.adler32(plain) if fmt == Fmt.ZLIB else zlib.crc32(plain))


def test_inflate_distance_32768_into_d():
    """A match of length 258 at distance 32768 at the stream's first byte, and one at 32768
    after some output (reaching D's middle)."""
    cfg = Config.server()
    d = dc.dictionary(71, 32768, "binary")
    toks = [("M", 258, 32768), ("L", 0x41), ("M", 100, 32768)]
    stream = dc.raw_stream(toks, cfg)
    plain = compress.expand(toks, d)
    assert dc.zlib_inflate(stream, d, Fmt.RAW) == plain
    r, _ = inflate_job(stream, Fmt.RAW, dictionary=d)
    assert (r.status, r.output) == (Status.OK, plain)
    # Without D the first distance is beyond the history: DIST_TOO_FAR at its symbol (bit 3 +
    # the 8-bit length code of 258).
    r, _ = inflate_job(stream, Fmt.RAW)
    assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, Err.DIST_TOO_FAR, 11)


def test_inflate_distance_beyond_d():
    """A dictionary shorter than a distance: DIST_TOO_FAR at the distance symbol."""
    cfg = Config.server()
    d = dc.dictionary(81, 100, "text")
    ok = dc.raw_stream([("M", 3, 100), ("M", 5, 103)], cfg)
    assert dc.zlib_inflate(ok, d, Fmt.RAW) == compress.expand([("M", 3, 100), ("M", 5, 103)], d)
    r, _ = inflate_job(ok, Fmt.RAW, dictionary=d)
    assert r.status == Status.OK
    bad = dc.raw_stream([("M", 3, 101)], cfg)
    with pytest.raises(zlib.error):
        dc.zlib_inflate(bad, d, Fmt.RAW)
    r, _ = inflate_job(bad, Fmt.RAW, dictionary=d)
    # Block header 3 bits, length code 257 (7 bits): the distance symbol is at bit 10.
    assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed) == \
        (Status.DATA_ERR, Err.DIST_TOO_FAR, 10, 1)
    # After 2 output bytes the distance 103 = 101 + 2 reaches D's first byte; 104 does not.
    toks = [("L", 1), ("L", 2), ("M", 3, 102)]
    assert inflate_job(dc.raw_stream(toks, cfg), Fmt.RAW, dictionary=d)[0].status == Status.OK
    toks = [("L", 1), ("L", 2), ("M", 3, 103)]
    r, _ = inflate_job(dc.raw_stream(toks, cfg), Fmt.RAW, dictionary=d)
    assert (r.err, r.err_bit_offset) == (Err.DIST_TOO_FAR, 3 + 8 + 8 + 7)


def test_inflate_dictid_errors():
    d = dc.dictionary(91, 500, "text")
    plain = dc.source_from(92, d, 2000)
    stream = dc.zlib_stream(plain, d, Fmt.ZLIB)
    assert stream[1] & 0x20
    # No dictionary: DICT_MISSING at DICTID's first bit; the two header bytes consumed.
    r, _ = inflate_job(stream, Fmt.ZLIB)
    assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed, r.bytes_produced) == \
        (Status.DATA_ERR, Err.DICT_MISSING, 16, 2, 0)
    assert r.checksum == 1
    # Another dictionary: DICT_MISMATCH at bit 16.
    for other in (d[:-1], d + b"x", bytes([d[0] ^ 1]) + d[1:]):
        r, _ = inflate_job(stream, Fmt.ZLIB, dictionary=other)
        assert (r.status, r.err, r.err_bit_offset, r.bytes_consumed) == \
            (Status.DATA_ERR, Err.DICT_MISMATCH, 16, 2)
    # DICTID cut short in the last job: TRUNCATED.
    r, _ = inflate_job(stream[:4], Fmt.ZLIB, dictionary=d)
    assert (r.status, r.err, r.err_bit_offset) == (Status.DATA_ERR, Err.TRUNCATED, 32)


def test_inflate_fdict_clear_ignores_d():
    """zlib without FDICT: D is not used, so a distance into D is DIST_TOO_FAR."""
    d = dc.dictionary(101, 1000, "text")
    plain = dc.source_from(102, d, 3000, reuse=0.9)
    # A stream without a dictionary decodes as usual with one given.
    s0 = zlib.compress(plain, 6)
    assert not s0[1] & 0x20
    r, _ = inflate_job(s0, Fmt.ZLIB, dictionary=d)
    assert (r.status, r.output) == (Status.OK, plain)
    # A raw stream compressed with D, framed as zlib without FDICT.
    raw = dc.zlib_stream(plain, d, Fmt.RAW)
    framed = bytes([0x78, 0x9C]) + raw + zlib.adler32(plain).to_bytes(4, "big")
    r, _ = inflate_job(framed, Fmt.ZLIB, dictionary=d)
    assert (r.status, r.err) == (Status.DATA_ERR, Err.DIST_TOO_FAR)
    with pytest.raises(zlib.error):
        dc.zlib_inflate(framed, d, Fmt.ZLIB)


@pytest.mark.parametrize("fmt", [Fmt.RAW, Fmt.ZLIB])
def test_stateful_stream_with_dict(fmt):
    """A stream that starts with D over several jobs: the later jobs' distances reach into D
    through the context record's history."""
    d = dc.dictionary(111, 20000, "text")
    plain = dc.source_from(112, d, 30000, reuse=0.7)
    stream = dc.zlib_stream(plain, d, fmt)
    for cuts in ([7, 100, 5000], [len(stream) // 3, 2 * len(stream) // 3], [6]):
        bounds = [0] + cuts + [len(stream)]
        rec = None
        out = b""
        for k in range(len(bounds) - 1):
            src = stream[bounds[k]:bounds[k + 1]]
            first, last = k == 0, k == len(bounds) - 2
            r, rec = inflate_job(src, fmt, first=first, last=last, record=rec,
                                 dictionary=d if first else None)
            assert r.status == Status.OK, (cuts, k, r.err)
            out += r.output
        assert out == plain
    # Without D the same cuts fail: the history does not hold it (raw: a distance too far;
    # zlib: DICT_MISSING in the first job).
    res = inflate_split(stream, fmt, [len(stream) // 3])
    assert any(r.status == Status.DATA_ERR for r, _ in res)


def test_stateful_record_holds_d():
    d = dc.dictionary(121, 1000, "text")
    plain = dc.source_from(122, d, 600)
    stream = dc.zlib_stream(plain, d, Fmt.RAW)
    r, rec = inflate_job(stream[:10], Fmt.RAW, last=False, dictionary=d)
    from ampmodel import inflate_ctx
    st = inflate_ctx.unpack(rec, Fmt.RAW)
    assert st.dict_len == 1000
    assert st.history == (d + r.output)[-st.history_len():]
    assert len(st.history) == min(1000 + st.out_total, 32768)


def test_dictid_cut_between_jobs():
    """A first job cut inside DICTID saves hdr_state 11 with D's Adler-32 (dict_id) and D in the
    history; the next job checks DICTID against it. Cut before FLG: D is not carried on and
    the next job ends with DICT_MISSING."""
    from ampmodel import inflate_ctx
    d = dc.dictionary(131, 300, "text")
    plain = dc.source_from(132, d, 500)
    stream = dc.zlib_stream(plain, d, Fmt.ZLIB)
    for cut in (2, 3, 5):
        r, rec = inflate_job(stream[:cut], Fmt.ZLIB, last=False, dictionary=d)
        assert r.status == Status.OK and r.bytes_produced == 0
        st = inflate_ctx.unpack(rec, Fmt.ZLIB)
        assert (st.phase, st.hdr_state) == (inflate_ctx.STREAM_HDR, inflate_ctx.HS_DICTID)
        assert (st.dict_len, st.dict_id, st.history) == (300, zlib.adler32(d), d)
        r2, _ = inflate_job(stream[cut:], Fmt.ZLIB, first=False, record=rec)
        assert (r2.status, r2.output) == (Status.OK, plain)
        # A stream whose DICTID names another dictionary: DICT_MISMATCH at bit 16.
        bad = stream[:2] + bytes([stream[2] ^ 1]) + stream[3:]
        r, rec = inflate_job(bad[:cut], Fmt.ZLIB, last=False, dictionary=d)
        r2, _ = inflate_job(bad[cut:], Fmt.ZLIB, first=False, record=rec)
        assert (r2.status, r2.err, r2.err_bit_offset, r2.bytes_consumed) == \
            (Status.DATA_ERR, Err.DICT_MISMATCH, 16, 0)
    r, rec = inflate_job(stream[:1], Fmt.ZLIB, last=False, dictionary=d)
    st = inflate_ctx.unpack(rec, Fmt.ZLIB)
    assert (st.dict_len, st.dict_id, st.history) == (0, 0, b"")
    r2, _ = inflate_job(stream[1:], Fmt.ZLIB, first=False, record=rec)
    assert (r2.status, r2.err, r2.err_bit_offset) == (Status.DATA_ERR, Err.DICT_MISSING, 16)
    # After DICTID, dict_id is 0 and dict_len stays in every record.
    r, rec = inflate_job(stream[:20], Fmt.ZLIB, last=False, dictionary=d)
    st = inflate_ctx.unpack(rec, Fmt.ZLIB)
    assert (st.dict_len, st.dict_id) == (300, 0)
    r2, rec2 = inflate_job(stream[20:40], Fmt.ZLIB, first=False, last=False, record=rec)
    assert inflate_ctx.unpack(rec2, Fmt.ZLIB).dict_len == 300
    # FDICT clear with D: dict_len 0.
    z0 = zlib.compress(plain)
    r, rec = inflate_job(z0[:10], Fmt.ZLIB, last=False, dictionary=d)
    assert inflate_ctx.unpack(rec, Fmt.ZLIB).dict_len == 0


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_expected_result_decompress_with_dict(cfg):
    d = dc.dictionary(141, 4000, "binary")
    plain = dc.source_from(142, d, 8000)
    for fmt in (Fmt.RAW, Fmt.ZLIB):
        stream = dc.zlib_stream(plain, d, fmt, 9)
        desc = Descriptor.decompress(0x10000, len(stream), 1 << 40, 9000, 1 << 41, fmt=fmt,
                                     flag_dict=1, dict_len=len(d), dict_addr=0x7777)
        mem = _mem({0x10000: stream, 0x7777: d})
        res = expected_result(desc, mem, cfg, streams=ContextStore())
        assert (res.status, res.output) == (Status.OK, plain)
        # The same job without flag_dict.
        res = expected_result(desc.copy(flag_dict=0, dict_len=0, dict_addr=0), mem, cfg)
        want = Err.DICT_MISSING if fmt == Fmt.ZLIB else Err.DIST_TOO_FAR
        assert (res.status, res.err) == (Status.DATA_ERR, want)
