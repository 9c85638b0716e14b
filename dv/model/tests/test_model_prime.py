"""Self-test of the model's priming (compression algorithm page, "Windows" and "Priming").

The page's windows are typed again here from its formulas (``pad``, ``G``, ``NP``, prime windows
of ``2W`` positions ending at ``seg_start``, search windows of ``W`` from ``seg_start``), with a
plain sequential hash table, and compared with ``compress.tokenize`` (tokens and drop count)
on random segments of both configurations, with primes that are and are not multiples of
``2W``, short segments and early ends inside the prime.
"""

import random

import pytest

import casegen
from ampmodel import compress
from ampmodel.codes import Level
from ampmodel.config import Config

CFGS = [Config.server(), Config.bringup()]


def page_windows(seg_start, seg_end, prime_len, w):
    """Position lists of the windows in processing order, from the page's formulas."""
    p0 = seg_start - prime_len
    out = []
    if prime_len > 0:
        pad = (2 * w - prime_len % (2 * w)) % (2 * w)
        g = p0 - pad
        n_prime = (prime_len + pad) // (2 * w)
        for j in range(n_prime):
            out.append([g + 2 * w * j + i for i in range(2 * w)
                        if p0 <= g + 2 * w * j + i < seg_end])
    k = 0
    while seg_start + k * w < seg_end:
        out.append([seg_start + k * w + i for i in range(w) if seg_start + k * w + i < seg_end])
        k += 1
    return out


def page_tokenize(src, cfg, level, seg_start, seg_end, prime_len):
    s = bytes(src[:seg_end])
    banks = cfg.hash_banks
    table = {}  # bucket -> (slot 0 position, slot 1 position)
    drops = 0
    match = {}
    for positions in page_windows(seg_start, seg_end, prime_len, cfg.clane_bytes):
        hashable = [p for p in positions if p + 3 <= seg_end]
        winner = {}
        for p in hashable:
            h = compress.hash3(s[p], s[p + 1], s[p + 2], cfg)
            winner.setdefault(h % banks, (p, h))
        reads = {b: table.get(h, (None, None)) for b, (_, h) in winner.items()}
        for p in hashable:
            h = compress.hash3(s[p], s[p + 1], s[p + 2], cfg)
            if winner[h % banks][1] != h:
                drops += 1
                continue
            if p < seg_start:
                continue
            k = min(8, seg_end - p)
            best = None
            for c in reads[h % banks]:
                if c is None or not 1 <= p - c <= cfg.cwin_bytes:
                    continue
                l8 = 0
                while l8 < k and s[c + l8] == s[p + l8]:
                    l8 += 1
                if best is None or l8 > best[0]:
                    best = (l8, p - c)
            if best is not None and best[0] >= 3:
                match[p] = best
        for b, (p, h) in winner.items():
            table[h] = (p, reads[b][0])
    tokens = []
    q = seg_start
    while q < seg_end:
        m = match.get(q)
        if m is not None and level == Level.DEFAULT and q + 1 < seg_end:
            m1 = match.get(q + 1)
            if m1 is not None and m1[0] > m[0]:
                m = None
        if m is None:
            tokens.append(("L", s[q]))
            q += 1
            continue
        length = m[0]
        if length == 8:
            limit = min(258, seg_end - q)
            while length < limit and s[q + length] == s[q - m[1] + length]:
                length += 1
        tokens.append(("M", length, m[1]))
        q += length
    return tokens, drops


def test_lane_windows_alignment():
    cfg = Config.server()
    w = cfg.clane_bytes
    g, wins = compress.lane_windows(10000, 10100, 37, cfg)
    pad = (2 * w - 37 % (2 * w)) % (2 * w)
    assert g == 10000 - 37 - pad and pad == 11
    prime = [x for x in wins if x[1] < 10000]
    assert len(prime) == 3 and prime[-1][0] + 2 * w == 10000
    assert prime[0] == (g, 10000 - 37, g + 2 * w)
    search = wins[len(prime):]
    assert search[0] == (10000, 10000, 10008) and search[-1] == (10096, 10096, 10100)
    # No prime: search windows only, from seg_start.
    g, wins = compress.lane_windows(500, 520, 0, cfg)
    assert g == 500 and [x[0] for x in wins] == [500, 508, 516]
    # Early end inside the prime (seg_end = P0 + D, D = 28 <= prime_len): the prime windows
    # keep their alignment and hold only [P0, P0 + D); no search window.
    g, wins = compress.lane_windows(4096, 4060, 64, cfg)
    assert wins == [(4032, 4032, 4048), (4048, 4048, 4060), (4064, 4064, 4064),
                    (4080, 4080, 4080)]


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_prime_windows_match_page(cfg):
    rng = random.Random(4242 + cfg.clane_bytes)
    w = cfg.clane_bytes
    win = cfg.cwin_bytes
    checked = 0
    for kind in ("text", "binary", "runs", "mixed", "incompressible"):
        data = casegen.KINDS[kind](rng.getrandbits(16), 3 * win + 4000)
        for _ in range(6):
            prime = rng.choice((0, 1, w, 2 * w - 1, 2 * w, 2 * w + 3, 1000, win - 5, win))
            start = rng.randint(prime, len(data) - 1)
            end = rng.randint(start, min(len(data), start + 3000))
            level = rng.choice((Level.FAST, Level.DEFAULT))
            got = compress.tokenize(data, cfg, level, start, end, prime)
            want = page_tokenize(data, cfg, level, start, end, prime)
            assert got == want, (kind, prime, start, end, level)
            assert compress.expand(got[0], data[start - prime:start]) == data[start:end]
            checked += 1
    assert checked == 30


@pytest.mark.parametrize("cfg", CFGS, ids=lambda c: c.name)
def test_prime_drops_counted(cfg):
    # Random bytes: prime windows of 2W positions drop more than search windows of W do, and
    # every drop of the prime is counted with the segment's.
    data = casegen.incompressible(5, 40000)
    w = cfg.clane_bytes
    prime = min(cfg.cwin_bytes, 8192)
    start = 20000
    _, d_primed = compress.tokenize(data, cfg, Level.FAST, start, start + 64, prime)
    _, d_plain = compress.tokenize(data, cfg, Level.FAST, start, start + 64, 0)
    per_window = (d_primed - d_plain) / (prime / (2 * w))
    assert d_primed > d_plain and 0 < per_window < 2 * w
    _, d_search = compress.tokenize(data, cfg, Level.FAST, start - prime, start, 0)
    assert d_primed - d_plain > d_search


def test_prime_zero_unchanged():
    # Without a prime the windows are those of an unprimed segment: tokens do not depend on
    # where the segment lies in the source once the bytes before it are not seen.
    cfg = Config.server()
    data = casegen.mixed(3, 20000)
    a = compress.tokenize(data, cfg, Level.FAST, 7001, 12000, 0)
    b = compress.tokenize(data[7001:12000], cfg, Level.FAST, 0, 4999, 0)
    assert a == b
