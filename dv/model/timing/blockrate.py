"""Inputs of the block-level conveyor model (conveyor.simulate_blocks) from the reference model:
the target job's data, each segment's tokens and its blocks under a block-close rule, with each
block's output bytes from the table builder's exact cost. Model figures, not measurements."""

import os
import sys
from functools import lru_cache
from typing import List, Sequence, Tuple

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, ".."))
sys.path.insert(0, os.path.join(HERE, "..", "..", "tests", "cases"))

from ampmodel import blocks as blk  # noqa: E402
from ampmodel import compress  # noqa: E402
from ampmodel.codes import Huff, Level  # noqa: E402
from ampmodel.config import Config  # noqa: E402

KIB = 1024
N_TARGET = 512 * KIB
P_TARGET = 8192
DATA_SEED = 401  # tb_compress_throughput's data seed


@lru_cache(maxsize=4)
def target_data(n: int = N_TARGET, seed: int = DATA_SEED) -> bytes:
    import casegen
    return casegen.text_binary(seed, n)


@lru_cache(maxsize=4)
def whole_tokens(n: int = N_TARGET, seed: int = DATA_SEED, server: bool = True):
    """Tokens of the whole job as one segment with their start offsets (for quick ratings:
    a segment's tokens are approximated by the whole job's tokens that start inside it)."""
    cfg = Config.server() if server else Config.bringup()
    data = target_data(n, seed)
    toks = compress.tokenize(data, cfg, Level.FAST, 0, n, 0)[0]
    starts, pos = [], 0
    for t in toks:
        starts.append(pos)
        pos += compress.token_bytes(t)
    return toks, starts


def approx_tokens(segs, n: int = N_TARGET, seed: int = DATA_SEED, server: bool = True):
    """Per segment, the whole job's tokens that start inside it; a match that runs past the
    segment's end is cut to a literal run (so every segment covers exactly its bytes)."""
    import bisect
    toks, starts = whole_tokens(n, seed, server)
    data = target_data(n, seed)
    out = []
    for s0, ln, _ in segs:
        i = bisect.bisect_left(starts, s0)
        j = bisect.bisect_left(starts, s0 + ln)
        seg = list(toks[i:j])
        # Leading bytes covered by a match that started in the previous segment: literals.
        head = [("L", b) for b in data[s0:starts[i] if i < len(starts) else s0 + ln]]
        if seg and seg[-1][0] == "M" and starts[j - 1] + seg[-1][1] > s0 + ln:
            last_start = starts[j - 1]
            seg[-1:] = [("L", b) for b in data[last_start:s0 + ln]]
        out.append(head + seg)
    return out


def exact_tokens(segs, n: int = N_TARGET, seed: int = DATA_SEED, server: bool = True):
    cfg = Config.server() if server else Config.bringup()
    data = target_data(n, seed)
    return [compress.tokenize(data, cfg, Level.FAST, s0, s0 + ln, p)[0] for s0, ln, p in segs]


def zone_bounds(seg_len: int, sizes: Sequence[int], period: int) -> List[int]:
    """Zone lengths in stream order of a candidate zone set: ``sizes`` counted back from the
    segment's end (last zone first), then zones of ``period`` bytes (one zone when 0)."""
    out = []
    left = seg_len
    for z in sizes:
        if left <= 0:
            break
        out.append(min(z, left))
        left -= out[-1]
    while left > 0:
        z = min(period, left) if period else left
        out.append(z)
        left -= z
    return out[::-1]


def make_blocks(tokens, tb: int, huff: int = Huff.DYNAMIC, bounds_fn=None,
                ratio: float = 0.0) -> List[Tuple[int, int, int, float]]:
    """(source bytes, tokens, used symbols, output bytes) of a segment's blocks under the
    taper zones (or the zone lengths ``bounds_fn(seg_len)`` of a candidate). With ``ratio``
    the output bytes are ``ratio`` times the source bytes and every symbol counts as used (a
    quick rating, no table is built)."""
    seg_len = sum(compress.token_bytes(t) for t in tokens)
    bl = blk.cut_blocks(tokens, tb, seg_len, bounds_fn(seg_len) if bounds_fn else None)
    out = []
    pos = 0
    if ratio:
        for b in bl:
            nbytes = sum(compress.token_bytes(t) for t in b)
            out.append((nbytes, len(b), 316, ratio * nbytes))
        return out
    for b in bl:
        f_ll, f_d, nbytes = blk.histograms(b)
        used = sum(1 for f in f_ll + f_d if f)
        plan = blk.plan_block(f_ll, f_d, nbytes, huff if huff != Huff.FIXED else Huff.DYNAMIC,
                              pos)
        if huff == Huff.FIXED:
            bits = plan.cost_fixed
        else:
            bits = plan.cost
            pos = plan.next_pos
        out.append((nbytes, len(b), used, bits / 8))
    return out


def quick_blocks(segs, tb: int = 16384, ratio: float = 0.553, n: int = N_TARGET,
                 seed: int = DATA_SEED, zone_bytes=None, server: bool = True):
    """Blocks of each segment from the whole job's token starts (no per-segment tokenization,
    no table): each taper zone is one block, split where it passes ``tb`` tokens or 65535
    bytes. For weight searches only; ratings use ``exact_tokens`` and ``make_blocks``."""
    import bisect
    _, starts = whole_tokens(n, seed, server)
    out = []
    for s0, ln, _ in segs:
        end = s0 + ln
        bounds = zone_bytes(ln) if zone_bytes else blk.taper_bounds(ln)
        blocks = []
        a = s0
        for zlen in bounds:
            z_end = a + zlen
            while a < z_end:
                i = bisect.bisect_left(starts, a)
                j = bisect.bisect_left(starts, z_end)
                b_end = z_end
                if j - i > tb:
                    b_end = starts[i + tb]
                if b_end - a > 65535:
                    b_end = a + 65535
                ntok = bisect.bisect_left(starts, b_end) - i
                blocks.append((b_end - a, max(1, ntok), 316, ratio * (b_end - a)))
                a = b_end
        assert a == end
        out.append(blocks)
    return out
