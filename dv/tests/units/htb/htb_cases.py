"""Histograms for the table-builder bench: seeded generators, each a pure function of its
arguments. A histogram is ``(f_ll, f_d, src_bytes)``: 286 literal/length counts with the
end-of-block's count at 256, 30 distance counts, and the block's source bytes (1 .. 65535).

Generators that stand for a real block keep the token buffer's limits: at most ``tb`` tokens
(plus the end-of-block), one distance per length symbol, at most 65535 source bytes. The
skewed ones (Fibonacci counts) use the counter range the unit page allows for any histogram.
"""

import random

import casegen
from ampmodel import compress
from ampmodel.blocks import cut_blocks, histograms
from ampmodel.codes import Level
from ampmodel.symbols import DIST_BASE, LENGTH_BASE

STORED_MAX = 65535


def _tokens_hist(tokens):
    return histograms(tokens)


def random_tokens(rng, tb, max_tokens=None):
    """A random token list of one block: literal share, literal alphabet, length and distance
    spreads all drawn at random, within ``tb`` tokens and 65535 source bytes."""
    n = rng.randint(1, max_tokens or tb)
    lit_share = rng.choice((1.0, 0.95, 0.7, 0.5, 0.2, 0.0, rng.random()))
    nlit_syms = rng.choice((1, 2, 16, 64, 256, rng.randint(1, 256)))
    lits = rng.sample(range(256), nlit_syms)
    skew = rng.choice((0.0, 1.0, 2.0))
    weights = [1.0 / (i + 1) ** skew for i in range(nlit_syms)]
    max_len = rng.choice((3, 10, 34, 258))
    dist_hi = rng.choice((1, 4, 256, 32768))
    toks = []
    nbytes = 0
    for _ in range(n):
        if rng.random() < lit_share:
            t = ("L", rng.choices(lits, weights)[0])
        else:
            t = ("M", rng.randint(3, max_len), rng.randint(1, dist_hi))
        b = 1 if t[0] == "L" else t[1]
        if nbytes + b > STORED_MAX:
            break
        toks.append(t)
        nbytes += b
    if not toks:
        toks = [("L", lits[0])]
    return toks


def random_hist(rng, tb, max_tokens=None):
    return _tokens_hist(random_tokens(rng, tb, max_tokens))


def data_hists(kind, seed, n, cfg, level=Level.FAST):
    """Histograms of the blocks the model cuts from a test input (casegen kinds)."""
    data = casegen.KINDS[kind](seed, n)
    toks, _ = compress.tokenize(data, cfg, level)
    return [_tokens_hist(b) for b in cut_blocks(toks, cfg.tokbuf_depth)]


def fib(n, a=1, b=1):
    out = [a, b]
    while len(out) < n:
        out.append(out[-1] + out[-2])
    return out[:n]


def fib_literals(n=18, stride=3):
    """Literal counts 1, 2, 3, 5, ... on n literal symbols; with the end-of-block's 1 the
    weights are Fibonacci numbers, a tree of depth n (deeper than 15 for n >= 16)."""
    f_ll = [0] * 286
    for i, c in enumerate(fib(n, 1, 2)):
        f_ll[(stride * i + 1) % 256] += c
    f_ll[256] = 1
    return f_ll, [0] * 30, sum(f_ll) - 1


def fib_distances(n=19, lit=5):
    """Fibonacci counts on n distance symbols (depth n - 1 > 15 for n >= 18), every match of
    length 3 (symbol 257), ``lit`` literals."""
    f_d = [0] * 30
    for i, c in enumerate(fib(n)):
        f_d[i] = c
    f_ll = [0] * 286
    f_ll[257] = sum(f_d)
    f_ll[65] = lit
    f_ll[256] = 1
    return f_ll, f_d, 3 * sum(f_d) + lit


def cl_limit_literals(seed=9):
    """Literal counts from Fibonacci weights on random symbols; seed 9 gives a code-length
    alphabet whose tree is deeper than 7 (the test checks it with the model)."""
    rng = random.Random(seed)
    f = [0] * 256
    syms = list(range(256))
    rng.shuffle(syms)
    k = rng.randint(20, 256)
    fb = fib(40)
    for s in sorted(syms[:k]):
        f[s] = rng.choice(fb[:rng.randint(3, 16)])
    f_ll = f + [0] * 30
    f_ll[256] = 1
    return f_ll, [0] * 30, sum(f)


def full_alphabet(rng, tb):
    """Every literal/length and every distance symbol used at least once."""
    f_ll = [1] * 286
    f_d = [1] * 30
    extra_lit = max(0, tb - 286 - 40)
    for _ in range(rng.randint(0, extra_lit)):
        f_ll[rng.randrange(256)] += 1
    nmatch = sum(f_ll[257:286])
    while sum(f_d) < nmatch:
        f_d[rng.randrange(30)] += 1
    while sum(f_d) > nmatch:
        f_ll[257 + rng.randrange(29)] += 1
        nmatch += 1
    f_ll[256] = 1
    nbytes = sum(f_ll[:256]) + sum(f_ll[257 + i] * LENGTH_BASE[i] for i in range(29))
    return f_ll, f_d, min(nbytes, STORED_MAX)


def full_block(rng, tb, kind):
    """A block of exactly ``tb`` tokens: all literals (``lit``), all matches of length 3 over
    many distances (``match``), or a mix (``mix``)."""
    toks = []
    if kind == "lit":
        toks = [("L", rng.getrandbits(8)) for _ in range(tb)]
    elif kind == "match":
        toks = [("M", 3, rng.randint(1, 32768)) for _ in range(tb)]
    else:
        while len(toks) < tb:
            if rng.random() < 0.6:
                toks.append(("L", rng.getrandbits(8)))
            else:
                toks.append(("M", 3, rng.randint(1, 4096)))
    return _tokens_hist(toks)


def single(sym_ll=None, n_ll=1, sym_d=None, n_d=0, lits=()):
    """A hand-made histogram: ``n_ll`` of literal/length symbol ``sym_ll``, ``n_d`` of distance
    symbol ``sym_d``, plus the literals ``lits``; end-of-block 1."""
    f_ll = [0] * 286
    f_d = [0] * 30
    nbytes = 0
    if sym_ll is not None:
        f_ll[sym_ll] += n_ll
        nbytes += n_ll * (1 if sym_ll < 256 else LENGTH_BASE[sym_ll - 257])
    if sym_d is not None:
        f_d[sym_d] += n_d
    for b in lits:
        f_ll[b] += 1
        nbytes += 1
    f_ll[256] += 1
    return f_ll, f_d, max(1, min(nbytes, STORED_MAX))


# Literal counts whose costs tie at pos 0 (found by a search with the model; the test checks the
# ties): stored = fixed < dynamic, stored = dynamic < fixed, fixed = dynamic < stored.
TIE_STORED_FIXED = ((152, 3), (153, 6), (156, 1), (164, 2), (167, 1), (178, 2), (191, 1),
                    (195, 2), (205, 1), (209, 1), (221, 4), (225, 1), (228, 1), (234, 2), (251, 2))
TIE_STORED_DYNAMIC = ((147, 2), (148, 1), (160, 2), (168, 4), (176, 2), (178, 2), (182, 2),
                      (220, 1), (222, 5), (223, 4), (234, 3), (239, 6))
TIE_FIXED_DYNAMIC = ((1, 3), (8, 5), (12, 4), (59, 2), (73, 7), (82, 7), (86, 2), (93, 2),
                     (101, 4), (128, 2), (156, 3), (164, 2), (166, 3), (187, 2), (190, 7),
                     (212, 1), (221, 1))


def literal_counts(pairs):
    """A literal-only histogram from (literal, count) pairs."""
    return single(lits=[b for b, c in pairs for _ in range(c)])


__all__ = ["literal_counts", "TIE_STORED_FIXED", "TIE_STORED_DYNAMIC", "TIE_FIXED_DYNAMIC",
           "random_hist", "random_tokens", "data_hists", "fib_literals", "fib_distances",
           "cl_limit_literals", "full_alphabet", "full_block", "single", "DIST_BASE"]
