"""Self-tests of the compress model: hand-computed cases from the compression algorithm page,
and every output inflated by Python's zlib (the independent implementation)."""

import random
import zlib

import casegen
import pytest

from ampmodel import bitstream, compress, framing
from ampmodel.blocks import cut_blocks
from ampmodel.codes import Fmt, Level
from ampmodel.config import Config
from ampmodel.job import compress_bytes

SRV = Config.server()
BU = Config.bringup()
CFGS = [SRV, BU]
WBITS = {Fmt.RAW: -15, Fmt.ZLIB: 15, Fmt.GZIP: 31}


def spec_hash(b0, b1, b2, cfg):
    """The hash of the compression algorithm page, typed again for the hand cases."""
    h12 = ((b0 << 4) ^ (b1 << 2) ^ b2 ^ (b0 >> 4)) & 0xFFF
    return (h12 ^ (h12 >> cfg.hash_w)) & (cfg.hash_buckets - 1)


def lits(data):
    return [("L", b) for b in data]


# ------------------------------------------------------------------------------------------------
# Hand-computed cases
# ------------------------------------------------------------------------------------------------
@pytest.mark.parametrize("cfg", CFGS)
def test_empty_job(cfg):
    assert compress.tokenize(b"", cfg) == ([], 0)
    assert compress_bytes(b"", cfg, Fmt.RAW)[0] == bytes([0x03, 0x00])
    cmf = 0x78 if cfg is SRV else 0x48
    z_fast = compress_bytes(b"", cfg, Fmt.ZLIB, Level.FAST)[0]
    assert z_fast[0] == cmf and (z_fast[0] * 256 + z_fast[1]) % 31 == 0
    assert z_fast[1] >> 6 == 1 and not z_fast[1] & 0x20
    assert z_fast[2:] == bytes([0x03, 0x00, 0, 0, 0, 1])
    z_def = compress_bytes(b"", cfg, Fmt.ZLIB, Level.DEFAULT)[0]
    assert z_def[1] >> 6 == 2
    if cfg is SRV:
        assert z_fast[:2] == bytes([0x78, 0x5E]) and z_def[:2] == bytes([0x78, 0x9C])
    g = compress_bytes(b"", cfg, Fmt.GZIP, Level.FAST)[0]
    assert g == bytes([0x1F, 0x8B, 8, 0, 0, 0, 0, 0, 4, 0xFF, 0x03, 0x00]) + bytes(8)
    g = compress_bytes(b"", cfg, Fmt.GZIP, Level.DEFAULT)[0]
    assert g[8] == 0


def test_one_literal_bits():
    # BFINAL 0, BTYPE 01, 'a' = 0x30 + 0x61 in 8 bits, EOB (7 zero bits), then BFINAL 1,
    # BTYPE 01, EOB, zero padding: bits 010 10010001 0000000 110 0000000 0000.
    assert compress_bytes(b"a", SRV, Fmt.RAW)[0] == bytes([0x4A, 0x04, 0x0C, 0x00])


def test_segment_end_not_last():
    bw = bitstream.BitWriter()
    bitstream.write_segment_end(bw, last=False)
    assert bw.getvalue() == bytes([0, 0, 0, 0xFF, 0xFF])


def test_zero_run_server():
    # Every position hashes to bucket 0 (bank 0, index 0). Window 0 reads an empty bucket;
    # positions 1..7 are served by the same read, so have no candidate. From window 1 on, slot 0
    # holds the first position of the previous window: a match at q has distance 8 + q mod 8.
    assert spec_hash(0, 0, 0, SRV) == 0
    data = bytes(1000)
    want = lits(bytes(8)) + [("M", 258, 8), ("M", 258, 10), ("M", 258, 12), ("M", 218, 14)]
    for level in (Level.FAST, Level.DEFAULT):
        assert compress.tokenize(data, SRV, level) == (want, 0)


def test_zero_run_bringup():
    assert spec_hash(0, 0, 0, BU) == 0
    data = bytes(1000)
    want = lits(bytes(4)) + [("M", 258, 4), ("M", 258, 6), ("M", 258, 4), ("M", 222, 6)]
    for level in (Level.FAST, Level.DEFAULT):
        assert compress.tokenize(data, BU, level) == (want, 0)


def _banks(data, start, stop, cfg):
    return [spec_hash(data[p], data[p + 1], data[p + 2], cfg) & (cfg.hash_banks - 1)
            for p in range(start, min(stop, len(data) - 2))]


def test_bank_conflict_drops_a_match():
    # Window 0 (0..7) has eight different banks; in window 1, position 8 ('jwr') and position 9
    # ('wrw', the trigram of position 0) share bank 8 with different bucket indexes: position 9
    # is dropped and loses its match of 8 at distance 9; position 10 matches 7 bytes.
    data = b"wrwwlhdg" + b"j" + b"wrwwlhdg"
    h = [spec_hash(data[p], data[p + 1], data[p + 2], SRV) for p in range(15)]
    assert len(set(_banks(data, 0, 8, SRV))) == 8
    assert h[8] & 15 == h[9] & 15 == 8 and h[8] >> 4 != h[9] >> 4
    assert len(set(_banks(data, 10, 15, SRV))) == 5 and 8 not in _banks(data, 10, 15, SRV)
    want = lits(data[:10]) + [("M", 7, 9)]
    for level in (Level.FAST, Level.DEFAULT):
        assert compress.tokenize(data, SRV, level) == (want, 1)
    # The same input with 'q' in place of 'j' has no conflict: position 9 matches 8 bytes.
    data = b"wrwwlhdg" + b"q" + b"wrwwlhdg"
    assert len(set(_banks(data, 8, 16, SRV))) == 7
    assert compress.tokenize(data, SRV, Level.FAST) == (lits(data[:9]) + [("M", 8, 9)], 0)


def test_same_bucket_in_window_served_from_one_read():
    # 'abcabcab' in window 0: positions 0, 3 and 6 hash to one bucket and are all served by the
    # read of the empty bucket (an update of the window is not seen by its own positions).
    # Without that rule position 3 would match position 0 for 5 bytes. In window 1, position 8
    # ('cab') reads slot 0 = position 2 (winner of its bank in window 0): a match of 8 at
    # distance 6.
    data = (b"abc" * 6)[:16]
    assert len(set(_banks(data, 0, 3, SRV))) == 3
    for level in (Level.FAST, Level.DEFAULT):
        assert compress.tokenize(data[:8], SRV, level) == (lits(data[:8]), 0)
        assert compress.tokenize(data, SRV, level) == (lits(data[:8]) + [("M", 8, 6)], 0)


def test_lazy_vs_greedy():
    # Window 2 (16..): 'abc' matches position 0 for 3 bytes at distance 16, 'bculdnxo' at 17
    # matches position 8 for 8 bytes at distance 9. Every window's banks differ.
    data = b"abcUXUXT" + b"bculdnxo" + b"abculdnxo"
    for w in (0, 8, 16):
        b = _banks(data, w, w + 8, SRV)
        assert len(set(b)) == len(b)
    fast = lits(data[:16]) + [("M", 3, 16), ("M", 6, 9)]
    lazy = lits(data[:17]) + [("M", 8, 9)]
    assert compress.tokenize(data, SRV, Level.FAST) == (fast, 0)
    assert compress.tokenize(data, SRV, Level.DEFAULT) == (lazy, 0)


def test_window_limit():
    # A repeat at distance WIN + 1 is out of the window; at WIN it is found.
    rng = random.Random(7)
    for cfg in CFGS:
        win = cfg.cwin_bytes
        for dist, found in ((win, True), (win + 1, False)):
            body = rng.randbytes(dist)
            data = body + body[:300]
            toks, _ = compress.tokenize(data, cfg, Level.FAST)
            ms = [t for t in toks if t[0] == "M" and t[2] == dist]
            assert bool(ms) == found
            assert all(t[2] <= win for t in toks if t[0] == "M")
            assert compress.expand(toks) == data


def test_token_word_roundtrip():
    for t in (("L", 0), ("L", 255), ("M", 3, 1), ("M", 258, 32768), ("M", 100, 4096)):
        assert compress.word_token(compress.token_word(t)) == t
    assert compress.token_word(("M", 258, 32768)) == (1 << 23) | (255 << 15) | 32767
    assert compress.token_word(("L", 0x41)) == 0x41 << 15


def test_block_cut():
    toks = [("L", 1)] * 10 + [("M", 258, 1)] * 300
    blocks = cut_blocks(toks, 16)
    assert [len(b) for b in blocks] == [16] * 19 + [6]
    toks = [("M", 258, 1)] * 600
    blocks = cut_blocks(toks, 16384)
    # 65535 // 258 = 254 matches per block (254 * 258 = 65532).
    assert [len(b) for b in blocks] == [254, 254, 92]
    toks = [("L", 0)] * 65535 + [("L", 1)]
    assert [len(b) for b in cut_blocks(toks, 1 << 20)] == [65535, 1]
    assert cut_blocks([], 16) == []


@pytest.mark.parametrize("cfg", CFGS)
def test_many_blocks_inflate(cfg):
    # More tokens than a token-buffer half: several blocks.
    data = casegen.incompressible(3, cfg.tokbuf_depth * 3 + 17)
    stream, toks, _ = compress_bytes(data, cfg, Fmt.RAW)
    ntok = len(toks[0])
    assert ntok > 2 * cfg.tokbuf_depth
    assert len(cut_blocks(toks[0], cfg.tokbuf_depth)) == -(-ntok // cfg.tokbuf_depth)
    assert zlib.decompress(stream, -15) == data


def test_checksums_against_zlib():
    rng = random.Random(11)
    for n in (0, 1, 5551, 5552, 5553, 100000):
        d = rng.randbytes(n)
        assert framing.crc32(d) == zlib.crc32(d)
        assert framing.adler32(d) == zlib.adler32(d)
    d = bytes([255]) * 200000
    assert framing.adler32(d) == zlib.adler32(d)


# ------------------------------------------------------------------------------------------------
# Random inputs: tokens expand to the input, streams inflate with zlib
# ------------------------------------------------------------------------------------------------
def _check_stream(data, cfg, fmt, level):
    stream, toks, drops = compress_bytes(data, cfg, fmt, level)
    assert zlib.decompress(stream, WBITS[fmt]) == data
    d = zlib.decompressobj(WBITS[fmt])
    assert d.decompress(stream) == data and d.eof and d.unused_data == b""
    assert compress.expand(toks[0]) == data
    for t in toks[0]:
        if t[0] == "M":
            assert 3 <= t[1] <= 258 and 1 <= t[2] <= cfg.cwin_bytes
    assert 0 <= drops[0] <= max(0, len(data) - 2)
    return stream


SIZES = [0, 1, 2, 3, 4, 5, 7, 8, 9, 15, 16, 17, 31, 64, 255, 1000, 4095, 4096, 4097, 65535,
         65536, 65537, 200000]


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
@pytest.mark.parametrize("kind", sorted(casegen.KINDS))
def test_random_inputs_inflate(cfg, kind):
    gen = casegen.KINDS[kind]
    for i, n in enumerate(SIZES):
        data = gen(1000 + i, n)
        fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3]
        level = (Level.FAST, Level.DEFAULT)[(i // 3) % 2]
        _check_stream(data, cfg, fmt, level)


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
@pytest.mark.parametrize("level", [Level.FAST, Level.DEFAULT])
def test_one_mib(cfg, level):
    data = casegen.mixed(77 + level, 1 << 20)
    for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
        stream, toks, _ = compress_bytes(data, cfg, fmt, level)
        assert zlib.decompress(stream, WBITS[fmt]) == data
    assert compress.expand(toks[0]) == data


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_long_runs_and_far_repeats(cfg):
    for seed in range(3):
        _check_stream(bytes([seed]) * (70000 + seed), cfg, Fmt.RAW, Level.FAST)
        _check_stream(casegen.far_repeat(seed, 3 * cfg.cwin_bytes, cfg.cwin_bytes), cfg,
                      Fmt.ZLIB, Level.DEFAULT)
        _check_stream(casegen.overlaps(seed, 20000), cfg, Fmt.GZIP, Level.FAST)


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_distance_window_exact_258(cfg):
    # A 258-byte repeat exactly CWIN_BYTES back (requirements corner case, one segment): the
    # zeros between the two copies only touch bucket 0, so slot 0 or 1 of the first copy's
    # bucket still holds position 0 when position CWIN_BYTES is read.
    win = cfg.cwin_bytes
    for seed in range(4):
        data = casegen.window_edge(seed, win)
        toks, _ = compress.tokenize(data, cfg, Level.FAST)
        q, at = 0, None
        for t in toks:
            if q == win:
                at = t
            q += compress.token_bytes(t)
        assert at == ("M", 258, win)
        _check_stream(data, cfg, Fmt.RAW, Level.FAST)
        _check_stream(data, cfg, Fmt.ZLIB, Level.DEFAULT)


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_segments_concatenate(cfg):
    # Multi-segment streams (next release): primed segments still inflate to the input.
    data = casegen.mixed(5, 50000)
    segs = [(0, 20000, 0), (20000, 17000, min(4096, cfg.cwin_bytes)), (37000, 13000, 8000)]
    for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
        stream, toks, _ = compress_bytes(data, cfg, fmt, Level.FAST, segs)
        assert zlib.decompress(stream, WBITS[fmt]) == data
    hist = data[20000 - min(4096, cfg.cwin_bytes):20000]
    assert compress.expand(toks[1], hist) == data[20000:37000]
