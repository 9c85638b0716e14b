"""Inputs of the level-best tests of the match-lane bench, and the model's coverage of them.

Directed inputs are zero filler with window-aligned (multiples of 64 bytes) occurrences of a
random nonzero pattern, each occurrence a prefix of the pattern of a chosen length followed by a
byte that differs: the compare length of the pattern's position against each occurrence is
then that length, whatever else the chains hold. Which cases an input reaches (chain depths,
the nice stop, ties, deferrals at p+1 and p+2, the good-enough skip, matches past SB) is counted
by the reference model (``compress_best.select_best`` events), never by the design.
"""

from ampmodel import compress_best
from ampmodel.codes import Level

BLOCK = 64


def nonzero(rng, n, avoid=()):
    out = bytearray()
    while len(out) < n:
        b = rng.randint(1, 255)
        if b not in avoid:
            out.append(b)
    return bytes(out)


def prefix_of(rng, pattern, n):
    """The first n bytes of pattern, then a nonzero byte that differs from pattern[n]."""
    return pattern[:n] + nonzero(rng, 1, (pattern[n],))


def occurrences(rng, w, lbs, lead=0):
    """Zero filler; occurrence j (a prefix of length lbs[j][1] of the pattern from its offset
    lbs[j][0]) at block ``lead + j``; the whole pattern at the block after them. Returns the
    bytes and the pattern's position."""
    q = BLOCK * (lead + len(lbs))
    buf = bytearray(q + BLOCK)
    pat = nonzero(rng, 2 * w + 3)
    for j, (off, lb) in enumerate(lbs):
        if lb:
            occ = prefix_of(rng, pat[off:], lb)
            buf[BLOCK * (lead + j):BLOCK * (lead + j) + len(occ)] = occ
    buf[q:q + len(pat)] = pat
    return bytes(buf), q


def depth_input(rng, w, depth):
    """``depth`` occurrences of compare length 3 with the oldest at 4 (depth <= 8); with 9 the
    oldest (6) is lost and slot 7 (5) is the longest usable one."""
    lbs = []
    for j in range(depth):
        lb = 3
        if j == 0:
            lb = 6 if depth == 9 else 4
        elif j == 1 and depth == 9:
            lb = 5
        lbs.append((0, lb))
    return occurrences(rng, w, lbs)[0]


# Compare lengths of q, q + 1 and q + 2 against their own occurrence (0: none), with GOOD.
LAZY_CASES = (
    ((3, 4, 0), 258), ((3, 0, 5), 258), ((3, 5, 6), 258), ((3, 5, 4), 258),
    ((4, 4, 0), 258), ((4, 0, 4), 258), ((4, 0, 6), 4), ((4, 0, 6), 5), ((4, 0, 6), 0),
)


def lazy_input(rng, w, lbs):
    return occurrences(rng, w, [(j, lb) for j, lb in enumerate(lbs)])[0]


def wrap_input(rng, win, spacing, count):
    """``count`` occurrences of one 12-byte pattern ``spacing`` bytes apart (a multiple of 64),
    zeros between: with spacing above WIN / 2 the chain holds slots whose real distance passes
    2^POS_W = 4 * WIN, where a distance taken modulo 2^POS_W alone would look usable."""
    pat = nonzero(rng, 12)
    buf = bytearray(spacing * count + BLOCK)
    for k in range(count + 1):
        buf[spacing * k:spacing * k + len(pat)] = pat
    return bytes(buf)


def coverage(segments, cfg):
    """Model events summed over level-best segments (``mlane_env.Segment``)."""
    ev = {}
    for s in segments:
        if s.level != Level.BEST:
            continue
        scan = compress_best.chain_candidates(s.src, cfg, s.seg_start, s.seg_end, s.prime_len)
        compress_best.select_best(scan, s.src, s.seg_start, s.seg_end, s.lengths, ev)
    return ev
