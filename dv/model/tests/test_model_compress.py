"""Self-tests of the compress model: hand-computed cases from the compression algorithm page,
and every output inflated by Python's zlib (the independent implementation), with huff fixed,
dynamic and auto, split jobs with priming, the degenerate histograms and the 15-bit and 7-bit
length limits; every dynamic block's tables checked complete and canonical and its header
decoded back to its code lengths by a reader written here."""

import random
import time
import zlib

import casegen
import pytest

from ampmodel import bitstream, blocks, compress, framing, huffman
from ampmodel.blocks import BT_DYNAMIC, BT_FIXED, BT_STORED, cut_blocks
from ampmodel.codes import Err, Fmt, Huff, Level, Status
from ampmodel.config import Config
from ampmodel.descriptor import Descriptor
from ampmodel.job import compress_bytes, compress_detail, expected_result, segment_plan
from ampmodel.symbols import CL_ORDER, DIST_BASE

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
    # The TB and 65535-byte limits alone (one zone over the whole segment).
    toks = [("L", 1)] * 10 + [("M", 258, 1)] * 300
    blocks = cut_blocks(toks, 16, bounds=[10 + 300 * 258])
    assert [len(b) for b in blocks] == [16] * 19 + [6]
    toks = [("M", 258, 1)] * 600
    blocks = cut_blocks(toks, 16384, bounds=[600 * 258])
    # 65535 // 258 = 254 matches per block (254 * 258 = 65532).
    assert [len(b) for b in blocks] == [254, 254, 92]
    toks = [("L", 0)] * 65535 + [("L", 1)]
    assert [len(b) for b in cut_blocks(toks, 1 << 20, bounds=[65536])] == [65535, 1]
    # With the taper zones (compression page, "Blocks"): 65536 bytes are zones of 16384 (the
    # part of a 32 KiB zone), 24576, 16384 and 8192 bytes counted back from the end.
    assert [len(b) for b in cut_blocks(toks, 1 << 20)] == [16384, 24576, 16384, 8192]
    # TB inside the zones: 10 literals and 300 matches of 258 (77,410 bytes) with TB = 16.
    toks = [("L", 1)] * 10 + [("M", 258, 1)] * 300
    bl = cut_blocks(toks, 16)
    assert all(len(b) <= 16 for b in bl) and [t for b in bl for t in b] == toks
    assert [len(b) for b in bl] == _zone_token_blocks(toks, 16)
    assert cut_blocks([], 16) == []


def _zone_token_blocks(tokens, tb):
    """Expected token counts of the blocks of a segment whose TB tokens stay under 65535 bytes:
    per taper zone, the tokens starting in it in runs of TB and the rest."""
    seg_len = sum(compress.token_bytes(t) for t in tokens)
    ends = []
    acc = 0
    for z in blocks.taper_bounds(seg_len):
        acc += z
        ends.append(acc)
    counts = [0] * len(ends)
    pos = 0
    zi = 0
    for t in tokens:
        while pos >= ends[zi]:
            zi += 1
        counts[zi] += 1
        pos += compress.token_bytes(t)
    out = []
    for c in counts:
        out += [tb] * (c // tb) + ([c % tb] if c % tb else [])
    return out


@pytest.mark.parametrize("cfg", CFGS)
def test_many_blocks_inflate(cfg):
    # More tokens than a token-buffer half: several blocks.
    data = casegen.incompressible(3, cfg.tokbuf_depth * 3 + 17)
    stream, toks, _ = compress_bytes(data, cfg, Fmt.RAW)
    ntok = len(toks[0])
    assert ntok > 2 * cfg.tokbuf_depth
    assert ([len(b) for b in cut_blocks(toks[0], cfg.tokbuf_depth)]
            == _zone_token_blocks(toks[0], cfg.tokbuf_depth))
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


# ------------------------------------------------------------------------------------------------
# Dynamic and auto Huffman, segment split (compression algorithm page, "Blocks" to "Completion")
# ------------------------------------------------------------------------------------------------
class _Bits:
    """Reads bits least significant first (an independent reader for the header checks)."""

    def __init__(self, value, n):
        self.v, self.n, self.k = value, n, 0

    def get(self, n):
        out = (self.v >> self.k) & ((1 << n) - 1)
        self.k += n
        assert self.k <= self.n, "header shorter than its fields"
        return out

    def huff(self, lengths):
        """One symbol of the canonical code of ``lengths``, by searching codes bit by bit."""
        codes = huffman.canonical_codes(lengths)
        table = {(n, c): s for s, (c, n) in enumerate(zip(codes, lengths)) if n}
        c = 0
        for n in range(1, 16):
            c = (c << 1) | self.get(1)
            if (n, c) in table:
                return table[(n, c)]
        raise AssertionError("no code matches")


def parse_header(plan):
    """Code lengths decoded from a plan's header bits as RFC 1951, section 3.2.7 reads them."""
    r = _Bits(plan.hdr_bits, plan.hdr_nbits)
    hlit, hdist, hclen = r.get(5) + 257, r.get(5) + 1, r.get(4) + 4
    len_cl = [0] * 19
    for s in CL_ORDER[:hclen]:
        len_cl[s] = r.get(3)
    seq = []
    while len(seq) < hlit + hdist:
        s = r.huff(len_cl)
        if s < 16:
            seq.append(s)
        elif s == 16:
            seq += [seq[-1]] * (3 + r.get(2))
        elif s == 17:
            seq += [0] * (3 + r.get(3))
        else:
            seq += [0] * (11 + r.get(7))
    assert len(seq) == hlit + hdist and r.k == r.n, "header bits left over or overrun"
    return hlit, hdist, hclen, len_cl, seq[:hlit], seq[hlit:]


def check_plan(plan):
    """Every table of a block complete and canonical, and its header decodes to its lengths."""
    for lengths, codes, lmax in ((plan.len_ll, plan.code_ll, 15), (plan.len_d, plan.code_d, 15),
                                 (plan.len_cl, plan.code_cl, 7)):
        assert huffman.check_code(lengths, codes, lmax) == []
    assert all((plan.f_ll[s] > 0) <= (plan.len_ll[s] > 0) for s in range(286))
    assert all((plan.f_d[s] > 0) <= (plan.len_d[s] > 0) for s in range(30))
    hlit, hdist, hclen, len_cl, ll, dd = parse_header(plan)
    assert (hlit, hdist, hclen) == (plan.hlit, plan.hdist, plan.hclen)
    assert len_cl == plan.len_cl
    assert ll + [0] * (286 - hlit) == plan.len_ll and dd + [0] * (30 - hdist) == plan.len_d


def check_job(data, cfg, fmt, level, huff, segs=None):
    d = compress_detail(data, cfg, fmt, level, huff, segs)
    assert zlib.decompress(d.stream, WBITS[fmt]) == data
    dz = zlib.decompressobj(WBITS[fmt])
    assert dz.decompress(d.stream) == data and dz.eof and dz.unused_data == b""
    assert d.checksum == (zlib.adler32(data) if fmt == Fmt.ZLIB else zlib.crc32(data))
    for seg, blks in zip(d.segments, d.blocks):
        pos = 0
        for b in blks:
            if huff == Huff.FIXED:
                assert b.plan is None
                continue
            assert b.plan.pos == pos
            check_plan(b.plan)
            if huff == Huff.DYNAMIC:
                assert b.btype == BT_DYNAMIC
            pos = b.plan.next_pos
    return d


HUFFS = [Huff.DYNAMIC, Huff.AUTO]


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
@pytest.mark.parametrize("huff", HUFFS, ids=lambda h: Huff(h).name)
@pytest.mark.parametrize("kind", sorted(casegen.KINDS))
def test_dynamic_random_inputs(cfg, huff, kind):
    gen = casegen.KINDS[kind]
    for i, n in enumerate(SIZES):
        data = gen(2000 + i, n)
        fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3]
        level = (Level.FAST, Level.DEFAULT)[(i // 3) % 2]
        check_job(data, cfg, fmt, level, huff)


def test_dynamic_hand_stream():
    # b"a" with huff = dynamic: BFINAL 0, BTYPE 10, then the plan's header, 'a', EOB, the final
    # empty fixed block. Symbols 'a' and 256 have one-bit codes ('a' = 0, EOB = 1).
    d = compress_detail(b"a", SRV, Fmt.RAW, Level.FAST, Huff.DYNAMIC)
    p = d.blocks[0][0].plan
    assert p.len_ll[0x61] == p.len_ll[256] == 1 and p.code_ll[0x61] == 0 and p.code_ll[256] == 1
    bits = 0b100 | (p.hdr_bits << 3)  # BFINAL 0 in bit 0, BTYPE 10 in bits 1..2
    n = 3 + p.hdr_nbits
    bits |= 0 << n  # 'a'
    bits |= 1 << (n + 1)  # end-of-block
    n += 2
    bits |= 0b011 << n  # BFINAL 1, BTYPE 01
    n += 3 + 7  # fixed end-of-block: seven zero bits
    want = bits.to_bytes((n + 7) // 8, "little")
    assert d.stream == want
    assert zlib.decompress(d.stream, -15) == b"a"


def _literal_tokens(counts, seed):
    toks = [("L", b) for b, c in enumerate(counts) for _ in range(c)]
    random.Random(seed).shuffle(toks)
    return toks


def _encode_tokens(toks, cfg, huff):
    data = compress.expand(toks)
    blks = blocks.plan_segment(toks, cfg.tokbuf_depth, huff)
    stream = bitstream.encode_segment(toks, cfg, True, huff, data, blks)
    assert zlib.decompress(stream, -15) == data
    for b in blks:
        if b.plan is not None:
            check_plan(b.plan)
    return blks


def test_fibonacci_literals_15_bit_limit():
    # Literal counts 1, 2, 3, 5, ... with the end-of-block's 1 make Fibonacci weights, a chain
    # of depth 18; the limited code is used. (Bring-up cannot reach the limit with real blocks:
    # depth 16 needs 17 symbols of total weight F(19) - 1 = 4180 > 4096 tokens + end-of-block.)
    # A block lies in one taper zone (compression page, "Blocks"): the tokens under test are
    # followed by 49152 literal bytes, so that they fill the segment's 32 KiB zone 3 alone.
    cfg = SRV
    tail = [("L", 0)] * blocks.TAPER_Z2
    counts = [0] * 256
    fb = [1, 2]
    while len(fb) < 18:
        fb.append(fb[-1] + fb[-2])
    for i, c in enumerate(fb):
        counts[3 * i + 1] = c
    toks = _literal_tokens(counts, 1)
    assert len(toks) < cfg.tokbuf_depth and len(toks) <= 32768
    blks = _encode_tokens(toks + tail, cfg, Huff.DYNAMIC)
    assert len(blks[0].tokens) == len(toks)
    p = blks[0].plan
    tree = huffman.tree_bl_count(p.f_ll, huffman.sort_symbols(p.f_ll))
    assert len(tree) - 1 == 18 and max(p.len_ll) == 15
    # Distance codes too: Fibonacci counts over 17 distance symbols (depth 16), after 8192
    # literals: 12372 tokens and 20732 bytes, one block in zone 3.
    fd = [1, 1]
    while len(fd) < 17:
        fd.append(fd[-1] + fd[-2])
    lits = [("L", b) for b in casegen.incompressible(2, 8192)]
    matches = [("M", 3, DIST_BASE[s]) for s, c in enumerate(fd) for _ in range(c)]
    random.Random(3).shuffle(matches)
    toks = lits + matches
    blks = _encode_tokens(toks + tail, cfg, Huff.DYNAMIC)
    assert len(blks[0].tokens) == len(toks)
    p = blks[0].plan
    assert sum(p.f_d) == sum(fd)
    assert max(p.len_d) == 15
    assert len(huffman.tree_bl_count(p.f_d, huffman.sort_symbols(p.f_d))) - 1 > 15


def _cl_limit_histogram(seed):
    """Literal counts from Fibonacci weights on random symbols (seed 9 makes the code-length
    alphabet's tree deeper than 7; found by a search over seeds, checked by the test)."""
    rng = random.Random(seed)
    f = [0] * 256
    syms = list(range(256))
    rng.shuffle(syms)
    k = rng.randint(20, 256)
    fb = [1, 1]
    while len(fb) < 40:
        fb.append(fb[-1] + fb[-2])
    for s in sorted(syms[:k]):
        f[s] = rng.choice(fb[:rng.randint(3, 16)])
    return f


def test_code_length_code_7_bit_limit():
    counts = _cl_limit_histogram(9)
    toks = _literal_tokens(counts, 2)
    blks = _encode_tokens(toks, SRV, Huff.DYNAMIC)
    p = blks[0].plan
    tree = huffman.tree_bl_count(p.f_cl, huffman.sort_symbols(p.f_cl))
    assert len(tree) - 1 > 7 and max(p.len_cl) == 7


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
@pytest.mark.parametrize("huff", HUFFS, ids=lambda h: Huff(h).name)
def test_degenerate_histograms(cfg, huff):
    # No match: two one-bit distance codes 0 and 1.
    d = check_job(casegen.incompressible(1, 3000), cfg, Fmt.RAW, Level.FAST, huff)
    p = d.blocks[0][0].plan
    assert sum(p.f_d) == 0 and p.len_d[:2] == [1, 1] and p.hdist == 2
    # A single distance code (distance 3, symbol 2) and its partner 0.
    toks = [("L", 1), ("L", 2), ("L", 3)] + [("M", 10, 3), ("L", 7)] * 50
    for b in _encode_tokens(toks, cfg, huff):
        if b.plan.btype == BT_DYNAMIC or huff == Huff.DYNAMIC:
            assert b.plan.len_d[0] == b.plan.len_d[2] == 1 and sum(b.plan.len_d) == 2
    # A single distance code 0 (distance 1): its partner is symbol 1.
    toks = [("L", 9)] + [("M", 258, 1)] * 100
    p = _encode_tokens(toks, cfg, huff)[0].plan
    assert [s for s in range(30) if p.f_d[s]] == [0] and p.len_d[:2] == [1, 1]
    assert sum(p.len_d) == 2 and p.hdist == 2
    # Only the highest distance symbol, 29: HDIST 30, partner 0.
    if cfg.cwin_bytes == 32768:
        lits = [("L", b) for b in casegen.incompressible(3, 32768)]
        blks = _encode_tokens(lits + [("M", 5, 24577)] * 10, cfg, huff)
        p = [b for b in blks if sum(b.plan.f_d)][-1].plan
        assert p.len_d[29] == p.len_d[0] == 1 and sum(p.len_d) == 2 and p.hdist == 30
        check_job(casegen.far_repeat(3, 3 * 32768, 32768), cfg, Fmt.RAW, Level.FAST, huff)
    # A single literal, and one literal value only.
    for data in (b"a", b"\xff", b"\x00", b"q" * 2):
        d = check_job(data, cfg, Fmt.RAW, Level.FAST, huff)
        assert d.blocks[0][0].plan.hlit == 257


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_full_token_blocks(cfg):
    # Random bytes: every token a literal, so each taper zone is cut into TB-token halves and
    # its rest (compression page, "Blocks").
    tb = cfg.tokbuf_depth
    data = casegen.incompressible(4, 2 * tb + 100)
    for huff in HUFFS:
        d = check_job(data, cfg, Fmt.ZLIB, Level.FAST, huff)
        want_len = _zone_token_blocks(d.tokens[0], tb)
        assert len(want_len) == 3
        assert [len(b.tokens) for b in d.blocks[0]] == want_len
        want = BT_DYNAMIC if huff == Huff.DYNAMIC else BT_STORED
        assert [b.btype for b in d.blocks[0]] == [want] * 3
        # Stored blocks start at pos 0, end byte aligned: every pos is 0.
        if huff == Huff.AUTO:
            assert [b.plan.pos for b in d.blocks[0]] == [0, 0, 0]


def test_auto_choices():
    cfg = SRV
    # 12000 random bytes: two taper zones (3808 and 8192 bytes), both stored.
    d = check_job(casegen.incompressible(5, 12000), cfg, Fmt.RAW, Level.FAST, Huff.AUTO)
    assert [b.btype for b in d.blocks[0]] == [BT_STORED, BT_STORED]
    for data in (b"a", b"hello", b"abcabcabc", b"hello, hello, hello"):
        d = check_job(data, cfg, Fmt.RAW, Level.FAST, Huff.AUTO)
        assert [b.btype for b in d.blocks[0]] == [BT_FIXED], data
    # 50000 bytes of text: zones of 808, 24576, 16384 and 8192 bytes; the three long ones are
    # dynamic (the short first one may be any type its costs give).
    d = check_job(casegen.text(6, 50000), cfg, Fmt.RAW, Level.FAST, Huff.AUTO)
    assert len(d.blocks[0]) == 4
    assert [b.btype for b in d.blocks[0]][1:] == [BT_DYNAMIC] * 3
    # pos follows the chosen types: a fixed block then a stored block in one segment.
    toks = [("L", 0x61)] * 10 + [("L", b) for b in casegen.incompressible(7, cfg.tokbuf_depth)]
    blks = _encode_tokens(toks, cfg, Huff.AUTO)
    assert len(blks) == 2 and blks[1].plan.pos == blks[0].plan.next_pos


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
@pytest.mark.parametrize("huff", [Huff.FIXED, Huff.DYNAMIC, Huff.AUTO],
                         ids=lambda h: Huff(h).name)
def test_split_jobs_inflate(cfg, huff):
    rng = random.Random(21 + huff)
    for i, (lanes, prime) in enumerate([(0, 0), (2, 8192), (4, 32768), (4, 8192), (2, 0),
                                        (0, 32768), (1, 32768)]):
        n = rng.choice((65536, 131072, 140001, 300000))
        data = casegen.mixed(100 + i, n)
        segs = segment_plan(n, cfg, lanes, prime)
        fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3]
        d = check_job(data, cfg, fmt, (Level.FAST, Level.DEFAULT)[i % 2], huff, segs)
        assert len(d.seg_streams) == len(segs)
        for k, (start, length, p) in enumerate(segs):
            hist = data[start - p:start]
            assert compress.expand(d.tokens[k], hist) == data[start:start + length]
            assert p == (0 if k == 0 else min(prime, cfg.cwin_bytes))
            # Every segment but the last ends in an empty stored block.
            if k < len(segs) - 1:
                assert d.seg_streams[k][-4:] == b"\x00\x00\xff\xff"
        assert framing.combine(fmt, d.seg_checksums, [s[1] for s in segs]) == d.checksum


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_match_258_at_window_across_segment(cfg):
    # Requirements corner case: a 258-byte match at distance exactly WIN that reaches back
    # across the boundary of segment 1 into its primed history (prime = WIN).
    win = cfg.cwin_bytes
    n = 3 * 32768 + 5000  # split on both configurations (threshold 2 * SEG_MIN + p)
    segs = segment_plan(n, cfg, 2, 32768)
    s1 = segs[1][0]
    assert segs[1][2] == win and s1 >= win
    rng = random.Random(8)
    rep = bytes(rng.randint(1, 255) for _ in range(258))
    data = bytearray(rng.randint(1, 255) for _ in range(n))
    # Zeros from the first copy to the second, so only bucket 0 is written in between.
    data[s1 - win:s1 + 258] = rep + bytes(win - 258) + rep
    data = bytes(data)
    for huff in (Huff.FIXED, Huff.DYNAMIC, Huff.AUTO):
        d = check_job(data, cfg, Fmt.ZLIB, Level.FAST, huff, segs)
        assert d.tokens[1][0] == ("M", 258, win)


def test_expected_result_dynamic_and_split():
    class Mem:
        def __init__(self):
            self.m = {}

        def write(self, a, b):
            self.m[a] = bytes(b)

        def read(self, a, n):
            for base, b in self.m.items():
                if base <= a and a + n <= base + len(b):
                    return b[a - base:a - base + n]
            raise KeyError(a)

    cfg = SRV
    mem = Mem()
    data = casegen.text_binary(3, 200000)
    mem.write(0x10000, data)
    d = Descriptor.compress(0x10000, len(data), 0x100000, 400000, 0x9000, fmt=Fmt.GZIP,
                            huff=Huff.DYNAMIC, lanes=4, prime=8192)
    r = expected_result(d, mem.read, cfg)
    assert r.status == Status.OK and zlib.decompress(r.output, 31) == data
    assert r.checksum == zlib.crc32(data) and r.bytes_produced == len(r.output)
    assert len(r.detail.segments) == 4 and len(r.tokens) == 4
    full = r.output
    # Split job over capacity: status and byte count defined, content not.
    r = expected_result(d.copy(dst_cap=1000), mem.read, cfg)
    assert (r.status, r.err, r.bytes_produced, r.output) == (
        Status.OUTPUT_OVERFLOW, Err.OUTPUT_FULL, 1000, None)
    # One segment over capacity: exactly the first dst_cap bytes.
    r1 = expected_result(d.copy(lanes=1, dst_cap=1000), mem.read, cfg)
    assert r1.status == Status.OUTPUT_OVERFLOW and len(r1.detail.segments) == 1
    assert r1.output == expected_result(d.copy(lanes=1), mem.read, cfg).output[:1000]
    r = expected_result(d.copy(dst_cap=len(full)), mem.read, cfg)
    assert r.status == Status.OK and r.output == full
    r = expected_result(d.copy(huff=Huff.AUTO, fmt=Fmt.ZLIB), mem.read, cfg)
    assert r.status == Status.OK and zlib.decompress(r.output) == data
    assert r.checksum == zlib.adler32(data)
    # Below 2 * SEG_MIN the job runs whole whatever lanes and prime say.
    small = Descriptor.compress(0x10000, 60000, 0x100000, 400000, 0x9000, huff=Huff.AUTO)
    outs = {expected_result(small.copy(lanes=ln, prime=pr), mem.read, cfg).output
            for ln, pr in ((0, 0), (1, 0), (2, 4096), (4, 32768))}
    assert len(outs) == 1


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_model_speed_512k(cfg):
    # The top tests predict 512 KiB jobs: the model takes seconds, not minutes.
    data = casegen.text_binary(9, 512 * 1024)
    t0 = time.perf_counter()
    d = compress_detail(data, cfg, Fmt.GZIP, Level.FAST, Huff.DYNAMIC,
                        segment_plan(len(data), cfg, 4, 8192))
    dt = time.perf_counter() - t0
    print(f"[{cfg.name}] 512 KiB, 4 lanes, prime 8K, dynamic: {dt:.2f} s, "
          f"{len(d.stream)} bytes (zlib level 1 {len(zlib.compress(data, 1))}, "
          f"level 6 {len(zlib.compress(data, 6))})")
    assert zlib.decompress(d.stream, 31) == data
    assert dt < 30
