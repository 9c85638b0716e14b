"""Self-tests of level best in the compress model (compression algorithm page, "Level best").

- A second implementation of the page's rules, typed again here from the page with other data
  structures (explicit windows, a table of eight (valid, position) slots per chain, byte-by-byte
  compares), against the model on random segments of every kind, with and without a prime, with
  random NICE and GOOD, in both configurations: tokens, drops and the chain depth.
- Directed cases built on zero filler with window-aligned occurrences of a random pattern (the
  construction is checked with the page's hash, so no other position shares the chains used):
  every chain depth 1 .. 8 reached and the ninth candidate lost, the nice stop, the newest slot
  winning a tie, deferral at p+1 and at p+2, ties that do not defer, the good-enough skip, a
  candidate at distance WIN used and one past it not, a candidate in the prime, a 258-byte match
  at distance WIN.
- Framing (zlib FLEVEL 3, gzip XFL 2), descriptor validation of level 2 and 3, lengths from SB
  up equal to the reset values, every output inflated by Python's zlib.
"""

import random
import zlib

import casegen
import pytest

from ampmodel import compress, compress_best, framing
from ampmodel.codes import Err, Fmt, Huff, Level, Status
from ampmodel.compress_best import BestLengths
from ampmodel.config import Config
from ampmodel.descriptor import Descriptor
from ampmodel.job import compress_detail, segment_plan

SRV = Config.server()
BU = Config.bringup()
CFGS = [SRV, BU]
WBITS = {Fmt.RAW: -15, Fmt.ZLIB: 15, Fmt.GZIP: 31}
BLOCK = 64  # directed cases place each occurrence at a multiple of 64 (a window start)


# ------------------------------------------------------------------------------------------------
# Second implementation of the page's rules
# ------------------------------------------------------------------------------------------------
def page_hb(b0, b1, b2, cfg):
    """Chain hash hb of the page: HB_W = HASH_W - 2, H/4 chains."""
    hb_w = cfg.hash_w - 2
    h12 = ((b0 << 4) ^ (b1 << 2) ^ b2 ^ (b0 >> 4)) & 0xFFF
    return (h12 ^ (h12 >> hb_w)) & (cfg.hash_buckets // 4 - 1)


def page_windows(seg_start, seg_end, prime_len, w):
    """Position lists of the prime windows (2W) then the search windows (W)."""
    p0 = seg_start - prime_len
    out = []
    if prime_len:
        pad = (-prime_len) % (2 * w)
        g = p0 - pad
        for j in range((prime_len + pad) // (2 * w)):
            out.append([g + 2 * w * j + i for i in range(2 * w)
                        if p0 <= g + 2 * w * j + i < seg_end])
    y = 0
    while seg_start + w * y < seg_end:
        out.append([seg_start + w * y + i for i in range(w) if seg_start + w * y + i < seg_end])
        y += 1
    return out


def page_best(src, cfg, seg_start, seg_end, prime_len, nice, good):
    """(tokens, drops, chain depth, served) of a level-best segment, read from the page."""
    w = cfg.clane_bytes
    sb = 2 * w
    nb = cfg.hash_banks
    bank_w = cfg.bank_w
    s = src[:seg_end]
    table = {}  # (bank, cidx) -> eight (valid, position) slots
    drops = 0
    depth = 0
    served_all = []
    found = {}  # position -> (LB, distance) of its match
    for positions in page_windows(seg_start, seg_end, prime_len, w):
        hashable = [p for p in positions if p + 3 <= seg_end]
        key = {p: page_hb(s[p], s[p + 1], s[p + 2], cfg) for p in hashable}
        winner = {}
        for p in hashable:  # the window's positions are in increasing offset
            winner.setdefault(key[p] % nb, p)
        read = {b: list(table.get((b, key[p] >> bank_w), [(0, 0)] * 8))
                for b, p in winner.items()}
        for p in hashable:
            b = key[p] % nb
            if key[p] >> bank_w != key[winner[b]] >> bank_w:
                drops += 1
                continue
            served_all.append(p)
            if p < seg_start:
                continue
            slots = read[b]
            u = 0
            for valid, c in slots:
                if not (valid and 1 <= p - c <= cfg.cwin_bytes):
                    break
                u += 1
            depth += u
            best = None
            for valid, c in slots[:u]:
                lb = 0
                while lb < min(sb, seg_end - p) and s[c + lb] == s[p + lb]:
                    lb += 1
                if best is None or lb > best[0]:
                    best = (lb, p - c)
                if best[0] >= max(nice, 3):
                    break
            if best is not None and best[0] >= 3:
                found[p] = best
        for b, p in winner.items():
            table[(b, key[p] >> bank_w)] = [(1, p)] + read[b][:7]
    tokens = []
    q = seg_start
    while q < seg_end:
        if q not in found:
            tokens.append(("L", s[q]))
            q += 1
            continue
        lb, d = found[q]
        if lb < max(good, 3) and any(x in found and found[x][0] > lb for x in (q + 1, q + 2)):
            tokens.append(("L", s[q]))
            q += 1
            continue
        n = 0
        while n < min(258, seg_end - q) and s[q + n] == s[q - d + n]:
            n += 1
        tokens.append(("M", n, d))
        q += n
    return tokens, drops, depth, served_all


def model_best(src, cfg, seg_start=0, seg_end=None, prime_len=0, nice=258, good=258):
    tr = compress.SegmentTrace()
    toks, drops = compress.tokenize(src, cfg, Level.BEST, seg_start,
                                    len(src) if seg_end is None else seg_end, prime_len, tr,
                                    BestLengths(nice, good))
    return toks, drops, tr.chain_depth, tr


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_model_equals_second_implementation(cfg):
    rng = random.Random(2402 + cfg.hash_banks)
    kinds = sorted(casegen.KINDS)
    runs = 0
    for trial in range(36):
        kind = kinds[trial % len(kinds)]
        n = rng.choice((1, 2, 3, 17, 300, 2000, 6000))
        data = casegen.KINDS[kind](rng.getrandbits(32), n)
        prime = rng.choice((0, 0, 1, 5, 2 * cfg.clane_bytes, 700, 1500))
        prime = min(prime, len(data) // 2)
        seg_start = prime + rng.choice((0, 0, 3))
        seg_start = min(seg_start, len(data))
        seg_end = rng.choice((len(data), max(seg_start, len(data) - rng.randint(0, 40))))
        nice = rng.choice((0, 3, 4, 5, 7, 8, 12, 16, 258, 511))
        good = rng.choice((0, 3, 4, 6, 8, 11, 16, 258, 511))
        want = page_best(data, cfg, seg_start, seg_end, prime, nice, good)
        got = model_best(data, cfg, seg_start, seg_end, prime, nice, good)
        assert got[:3] == want[:3], (kind, n, prime, seg_start, seg_end, nice, good)
        assert got[3].served == want[3]
        assert compress.expand(got[0], data[:seg_start]) == data[seg_start:seg_end]
        runs += 1
    assert runs == 36


# ------------------------------------------------------------------------------------------------
# Directed cases
# ------------------------------------------------------------------------------------------------
class Layout:
    """Zero filler with byte strings placed at window-aligned offsets.

    ``put(pos, bytes)`` places a string; ``keys`` are the positions whose chains a case uses.
    ``clean()`` holds when no position other than one that repeats the first three bytes of a
    key position hashes to a key's chain, and the key positions of one window are served (no
    earlier position of the window in the same bank with another chain index)."""

    def __init__(self, cfg, n):
        self.cfg = cfg
        self.buf = bytearray(n)
        self.keys = []

    def put(self, pos, data):
        self.buf[pos:pos + len(data)] = data

    def clean(self, seg_start=0):
        cfg = self.cfg
        s = bytes(self.buf)
        key3 = {s[k:k + 3] for k in self.keys}
        key_hb = {page_hb(*s[k:k + 3], cfg) for k in self.keys}
        for p in range(len(s) - 2):
            if s[p:p + 3] not in key3 and page_hb(*s[p:p + 3], cfg) in key_hb:
                return False
        w = cfg.clane_bytes
        for k in self.keys:
            org = seg_start + (k - seg_start) // w * w if k >= seg_start else k
            hb = page_hb(*s[k:k + 3], cfg)
            for p in range(org, k):
                e = page_hb(*s[p:p + 3], cfg)
                if e % cfg.hash_banks == hb % cfg.hash_banks and e != hb:
                    return False
        return True


def nonzero(rng, n, avoid=()):
    out = bytearray()
    while len(out) < n:
        b = rng.randint(1, 255)
        if b not in avoid:
            out.append(b)
    return bytes(out)


def prefix_of(rng, pattern, n):
    """The first n bytes of pattern, then one nonzero byte that differs from pattern[n]."""
    return pattern[:n] + nonzero(rng, 1, (pattern[n],))


def tokens_at(tokens, q, count, start=0):
    """The ``count`` tokens from source position ``q`` (a token must start there)."""
    pos = start
    for i, t in enumerate(tokens):
        if pos == q:
            return tokens[i:i + count]
        pos += compress.token_bytes(t)
    raise AssertionError(f"no token starts at position {q}")


def build(cfg, seed, make):
    """Retries ``make(rng) -> Layout`` until its construction is clean."""
    rng = random.Random(seed)
    for _ in range(400):
        lay = make(rng)
        if lay.clean():
            return lay
    raise AssertionError("no clean layout in 400 tries")


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
@pytest.mark.parametrize("depth", list(range(1, 10)))
def test_chain_depth_reached(cfg, depth):
    """``depth`` earlier occurrences; with depth <= 8 the oldest (longest compare) is chosen,
    with 9 the oldest is lost and slot 7 (one byte longer than the rest) is chosen."""
    q = BLOCK * (depth + 1)

    def make(rng):
        lay = Layout(cfg, q + BLOCK)
        pat = nonzero(rng, 2 * cfg.clane_bytes + 1)
        for j in range(depth):
            lb = 3
            if j == 0:
                lb = 6 if depth == 9 else 4
            elif j == 1 and depth == 9:
                lb = 5
            lay.put(BLOCK * j, prefix_of(rng, pat, lb))
            lay.keys.append(BLOCK * j)
        lay.put(q, pat)
        lay.keys.append(q)
        lay.pat = pat
        return lay

    lay = build(cfg, 100 * depth + cfg.hash_banks, make)
    src = bytes(lay.buf)
    toks = model_best(src, cfg)[0]
    oldest = 1 if depth == 9 else 0
    want_lb = 5 if depth == 9 else 4
    assert tokens_at(toks, q, 1) == [("M", want_lb, q - BLOCK * oldest)]
    assert toks == page_best(src, cfg, 0, len(src), 0, 258, 258)[0]
    # The nice stop: NICE 3 takes the newest slot, the first whose compare length reaches 3
    # (with nine occurrences q + 1 then has a longer match and q is deferred).
    toks = model_best(src, cfg, nice=3)[0]
    assert toks == page_best(src, cfg, 0, len(src), 0, 3, 258)[0]
    if depth <= 8:
        newest = BLOCK * (depth - 1)
        want = ("M", 3, q - newest) if depth > 1 else ("M", 4, q)
        assert tokens_at(toks, q, 1) == [want]


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_nice_stop_and_tie(cfg):
    """Slots 0, 1, 2 with compare lengths 4, 4, 6: NICE 4 stops at slot 0, NICE 5 and 258 scan
    on to slot 2; with 4, 4 only the newest slot wins the tie. GOOD 3 takes every match
    without the lazy test (q + 1 has the occurrences' shifted copies)."""
    q = 4 * BLOCK

    def make(rng):
        lay = Layout(cfg, q + BLOCK)
        pat = nonzero(rng, 2 * cfg.clane_bytes + 1)
        for j, lb in enumerate((6, 4, 4)):
            lay.put(BLOCK * j, prefix_of(rng, pat, lb))
            lay.keys.append(BLOCK * j)
        lay.put(q, pat)
        lay.keys.append(q)
        return lay

    src = bytes(build(cfg, 7, make).buf)
    assert tokens_at(model_best(src, cfg, nice=4, good=3)[0], q, 1) == [("M", 4, q - 2 * BLOCK)]
    assert tokens_at(model_best(src, cfg, nice=5, good=3)[0], q, 1) == [("M", 6, q)]
    assert tokens_at(model_best(src, cfg, nice=258, good=3)[0], q, 1) == [("M", 6, q)]
    # Ties: drop the occurrence with 6; the two with 4 tie and the newest (slot 0) wins.
    src2 = bytearray(src)
    src2[0:BLOCK] = bytes(BLOCK)
    toks = model_best(bytes(src2), cfg, good=3)[0]
    assert tokens_at(toks, q, 1) == [("M", 4, q - 2 * BLOCK)]


LAZY_CASES = [
    # (name, compare lengths of q, q+1, q+2 against their own earlier occurrence (0: none),
    #  GOOD, expected token kinds from q: 'L' or a match length)
    ("p+1 longer", (3, 4, 0), 258, ["L", 4]),
    ("p+2 longer", (3, 0, 5), 258, ["L", "L", 5]),
    ("both longer", (3, 5, 6), 258, ["L", "L", 6]),
    ("p+1 longer, p+2 shorter", (3, 5, 4), 258, ["L", 5]),
    ("tie at p+1", (4, 4, 0), 258, [4]),
    ("tie at p+2", (4, 0, 4), 258, [4]),
    ("good skips the test", (4, 0, 6), 4, [4]),
    ("good above defers", (4, 0, 6), 5, ["L", "L", 6]),
    ("good 0 is 3", (4, 0, 6), 0, [4]),
]


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
@pytest.mark.parametrize("case", LAZY_CASES, ids=lambda c: c[0])
def test_two_position_lazy(cfg, case):
    name, lbs, good, kinds = case
    q = 4 * BLOCK

    def make(rng):
        lay = Layout(cfg, q + BLOCK)
        pat = nonzero(rng, 2 * cfg.clane_bytes + 3)
        for j, lb in enumerate(lbs):
            if lb:
                lay.put(BLOCK * j, prefix_of(rng, pat[j:], lb))
                lay.keys.append(BLOCK * j)
        lay.put(q, pat)
        lay.keys += [q, q + 1, q + 2]
        return lay

    lay = build(cfg, 31 + len(name), make)
    src = bytes(lay.buf)
    toks = model_best(src, cfg, good=good)[0]
    got = tokens_at(toks, q, len(kinds))
    want = []
    pos = q
    for k in kinds:
        if k == "L":
            want.append(("L", src[pos]))
            pos += 1
        else:
            j = pos - q
            want.append(("M", k, q + j - BLOCK * j))
            pos += k
    assert got == want, name
    assert toks == page_best(src, cfg, 0, len(src), 0, 258, good)[0]


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_window_edge_usable(cfg):
    """An occurrence at distance WIN is used; an older, longer one at WIN + 64 is not."""
    win = cfg.cwin_bytes
    q = win + 2 * BLOCK

    def make(rng):
        lay = Layout(cfg, q + BLOCK)
        pat = nonzero(rng, 2 * cfg.clane_bytes + 1)
        lay.put(q - win - BLOCK, prefix_of(rng, pat, 7))
        lay.put(q - win, prefix_of(rng, pat, 4))
        lay.put(q, pat)
        lay.keys += [q - win - BLOCK, q - win, q]
        return lay

    src = bytes(build(cfg, 5, make).buf)
    toks, _, _, tr = model_best(src, cfg)
    assert tokens_at(toks, q, 1) == [("M", 4, win)]
    # Without the one at WIN the chain's newest usable prefix is empty: a literal.
    src2 = bytearray(src)
    src2[q - win:q - win + BLOCK] = bytes(BLOCK)
    assert tokens_at(model_best(bytes(src2), cfg)[0], q, 1) == [("L", src[q])]


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_prime_candidate(cfg):
    """An occurrence in the prime is a candidate of the segment's first position."""
    prime = 2 * BLOCK
    q = prime

    def make(rng):
        lay = Layout(cfg, q + BLOCK)
        pat = nonzero(rng, 2 * cfg.clane_bytes + 1)
        lay.put(0, prefix_of(rng, pat, 5))
        lay.put(q, pat)
        lay.keys += [0, q]
        return lay

    src = bytes(build(cfg, 9, make).buf)
    toks = model_best(src, cfg, seg_start=q, prime_len=prime)[0]
    assert toks[0] == ("M", 5, q)
    # Without the prime the segment starts with a literal.
    assert model_best(src, cfg, seg_start=q, prime_len=0)[0][0] == ("L", src[q])


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_258_at_window_distance(cfg):
    win = cfg.cwin_bytes
    hits = 0
    for seed in range(4):
        data = casegen.window_edge(seed, win)
        toks = model_best(data, cfg)[0]
        hits += toks.count(("M", 258, win))
        assert compress.expand(toks) == data
    assert hits >= 1


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_lengths_from_sb_equal_reset(cfg):
    """Compare lengths are at most SB = 2W: NICE and GOOD from SB up act as the reset values;
    below SB they change the output of this input."""
    data = casegen.text_binary(11, 40000)
    sb = 2 * cfg.clane_bytes
    ref = model_best(data, cfg)[0]
    assert model_best(data, cfg, nice=sb, good=sb)[0] == ref
    assert model_best(data, cfg, nice=511, good=sb + 1)[0] == ref
    assert model_best(data, cfg, nice=sb - 1)[0] != ref
    assert model_best(data, cfg, good=3)[0] != ref
    assert compress_best.BEST_NICE_RESET == 258 and compress_best.BEST_GOOD_RESET == 258
    with pytest.raises(ValueError):
        BestLengths(512, 3)


# ------------------------------------------------------------------------------------------------
# Framing, validation, whole jobs
# ------------------------------------------------------------------------------------------------
def test_framing_level_best():
    for cfg in CFGS:
        h = framing.zlib_header(cfg, Level.BEST)
        assert h[1] >> 6 == 3 and (h[0] * 256 + h[1]) % 31 == 0 and not h[1] & 0x20
        assert h[0] == ((cfg.cwin_log2 - 8) << 4) | 8
    g = framing.gzip_header(Level.BEST)
    assert g == bytes([0x1F, 0x8B, 8, 0, 0, 0, 0, 0, 2, 0xFF])
    # Fast and default keep their values.
    assert framing.gzip_header(Level.FAST)[8] == 4 and framing.gzip_header(Level.DEFAULT)[8] == 0
    assert framing.zlib_header(SRV, Level.FAST)[1] >> 6 == 1
    assert framing.zlib_header(SRV, Level.DEFAULT)[1] >> 6 == 2


def test_validation_level():
    c = Descriptor.compress(src_addr=0x1000, src_len=100, dst_addr=0x2000, dst_cap=200,
                            cmpl_addr=0x3000)
    assert c.copy(level=2).validate() == (Status.OK, Err.NONE)
    assert c.copy(level=3).validate() == (Status.INVALID_DESC, Err.BAD_LEVEL)


def test_level3_in_the_lane_is_default():
    data = casegen.text(3, 3000)
    assert compress.tokenize(data, SRV, 3) == compress.tokenize(data, SRV, Level.DEFAULT)


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_jobs_inflate(cfg):
    rng = random.Random(77)
    for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
        for huff in (Huff.FIXED, Huff.DYNAMIC, Huff.AUTO):
            for lanes, prime in ((1, 0), (4, 4096)):
                n = rng.choice((0, 1, 500, 9000, 70000 if lanes == 4 else 20000))
                data = casegen.mixed(rng.getrandbits(16), n)
                segs = segment_plan(len(data), cfg, lanes, prime)
                d = compress_detail(data, cfg, fmt, Level.BEST, huff, segs,
                                    BestLengths(rng.choice((3, 8, 258)), rng.choice((3, 258))))
                assert zlib.decompress(d.stream, WBITS[fmt]) == data, (fmt, huff, n)
                assert len(d.chain_depths) == len(segs)
                if fmt == Fmt.ZLIB:
                    assert d.stream[1] >> 6 == 3
                if fmt == Fmt.GZIP:
                    assert d.stream[8] == 2


def test_best_not_larger_than_default_on_text():
    data = casegen.text_binary(5, 100000)
    sizes = {lv: len(compress_detail(data, SRV, Fmt.RAW, lv, Huff.DYNAMIC).stream)
             for lv in (Level.DEFAULT, Level.BEST)}
    assert sizes[Level.BEST] < sizes[Level.DEFAULT], sizes
