"""Self-test of the block taper (compression page, "Blocks"): the zones counted back from a
segment's end, the block cut on them, the count bound and the blocks of split jobs. Expected
values are the page's figures and its definition applied by hand, not the model's output."""

import random
import zlib

import pytest

import casegen
from ampmodel import blocks
from ampmodel.blocks import cut_blocks, taper_bounds, taper_zone
from ampmodel.codes import Fmt, Huff, Level
from ampmodel.compress import token_bytes
from ampmodel.config import Config
from ampmodel.job import compress_detail
from ampmodel.segments import segment_plan

CFGS = [Config.server(), Config.bringup()]


def test_zone_boundaries():
    # The page's zone(u): 8 KiB, 16 KiB, 24 KiB, then 32 KiB zones.
    cases = {0: 0, 8191: 0, 8192: 1, 24575: 1, 24576: 2, 49151: 2, 49152: 3, 81919: 3,
             81920: 4, 114687: 4, 114688: 5}
    for u, z in cases.items():
        assert taper_zone(u) == z, u


def test_zone_lengths_of_the_page_examples():
    assert taper_bounds(40000) == [15424, 16384, 8192]
    assert taper_bounds(93840) == [11920, 32768, 24576, 16384, 8192]
    assert taper_bounds(8192) == [8192]
    assert taper_bounds(8193) == [1, 8192]
    assert taper_bounds(1) == [1]
    assert taper_bounds(0) == []


def test_zone_count_bound():
    for seg_len in list(range(1, 70000, 331)) + [2 ** 20, 2 ** 22 + 5, 3 * 2 ** 21 - 1]:
        z = taper_bounds(seg_len)
        assert sum(z) == seg_len
        assert len(z) <= (seg_len >> 15) + 3, seg_len
        # Zone lengths from the end: 8192, 16384, 24576, then 32768 (the first one partial).
        full = [8192, 16384, 24576] + [32768] * len(z)
        assert z[::-1][:-1] == full[:len(z) - 1]
        assert 0 < z[0] <= full[len(z) - 1]


def test_literal_blocks_are_the_zones():
    # Literals only, a large TB: every zone is one block, of exactly the zone's bytes.
    seg_len = 100000
    toks = [("L", 7)] * seg_len
    got = [len(b) for b in cut_blocks(toks, 1 << 20)]
    # Counted back from the end: 8192, 16384, 24576, 32768, and the 18080 bytes left.
    assert got == [18080, 32768, 24576, 16384, 8192]
    assert sum(got) == seg_len


def test_match_belongs_to_the_zone_of_its_first_byte():
    # A segment of 8192 + 300 bytes: zone 1 is the first 300 bytes. A match of 258 starting at
    # offset 100 reaches offset 357 (into zone 0) and still belongs to zone 1.
    toks = [("L", 1)] * 100 + [("M", 258, 1)] + [("L", 2)] * (8192 + 300 - 358)
    assert sum(token_bytes(t) for t in toks) == 8492
    bl = cut_blocks(toks, 1 << 20)
    assert [len(b) for b in bl] == [101, 8192 + 300 - 358]
    assert sum(token_bytes(t) for t in bl[0]) == 358


def test_tb_and_stored_limits_inside_a_zone():
    # Without zones (one zone of the whole segment) the TB and 65535-byte limits alone.
    toks = [("L", 1)] * 10 + [("M", 258, 1)] * 300
    seg_len = sum(token_bytes(t) for t in toks)
    assert [len(b) for b in cut_blocks(toks, 16, bounds=[seg_len])] == [16] * 19 + [6]
    toks = [("M", 258, 1)] * 600
    assert [len(b) for b in cut_blocks(toks, 16384, bounds=[600 * 258])] == [254, 254, 92]
    # With the zones: 600 matches of 258 bytes = 154,800 bytes; zones counted back 8,192,
    # 16,384, 24,576, 32,768, 32,768, 32,768 and the 7,344 bytes left, each split at 254
    # matches where longer; a match starts a zone when its first byte does.
    bl = cut_blocks(toks, 16384)
    starts = []
    pos = 0
    for b in bl:
        starts.append(pos)
        pos += sum(token_bytes(t) for t in b)
    assert pos == 154800
    for b, s in zip(bl, starts):
        nbytes = sum(token_bytes(t) for t in b)
        assert nbytes <= 65535 and len(b) <= 16384
        # every token of the block lies in the zone of the block's first token
        u0 = 154800 - 1 - s
        assert all(taper_zone(154800 - 1 - (s + 258 * i)) == taper_zone(u0)
                   for i in range(len(b)))
    assert cut_blocks([], 16) == []


def test_block_count_bound_random_tokens():
    rng = random.Random(5)
    for _ in range(40):
        toks = []
        n = rng.randint(1, 300000)
        left = n
        while left:
            if left >= 3 and rng.random() < 0.4:
                ln = rng.randint(3, min(258, left))
                toks.append(("M", ln, rng.randint(1, 32768)))
            else:
                ln = 1
                toks.append(("L", rng.randrange(256)))
            left -= ln
        tb = rng.choice((4096, 16384))
        bl = cut_blocks(toks, tb)
        assert len(bl) <= (n >> 12) + (n >> 15) + 3
        assert [t for b in bl for t in b] == toks
        # No block holds two zones; the last block lies within the last 8 KiB.
        pos = 0
        for b in bl:
            z = {taper_zone(n - 1 - p) for p in _starts(b, pos)}
            assert len(z) == 1
            pos += sum(token_bytes(t) for t in b)
        last_start = n - sum(token_bytes(t) for t in bl[-1])
        assert n - last_start <= 8192


def _starts(block, pos):
    out = []
    for t in block:
        out.append(pos)
        pos += token_bytes(t)
    return out


def test_early_end_counts_from_the_command_length():
    # A segment cut short by a read error: the zones still count from seg_len.
    toks = [("L", 3)] * 20000
    assert [len(b) for b in cut_blocks(toks, 1 << 20, seg_len=40000)] == [15424, 4576]


@pytest.mark.parametrize("cfg", CFGS)
def test_split_job_blocks(cfg):
    # A split job of the text-and-binary mix: each segment's blocks follow its zones, its last
    # block covers at most the last 8 KiB, and the stream inflates.
    n = 200 * 1024
    data = casegen.text_binary(17, n)
    segs = segment_plan(n, 4, 8192, cfg)
    assert len(segs) > 1
    d = compress_detail(data, cfg, Fmt.RAW, Level.FAST, Huff.DYNAMIC, segs)
    assert zlib.decompress(d.stream, -15) == data
    for (s0, ln, _), sb in zip(d.segments, d.blocks):
        zones = taper_bounds(ln)
        ends = [sum(zones[:i + 1]) for i in range(len(zones))]
        offs = [b.src_offset for b in sb] + [ln]
        assert offs[0] == 0
        # Every zone boundary is a block boundary, up to the match that runs across it.
        for e in ends[:-1]:
            assert any(e <= o < e + 258 for o in offs), (ln, e, offs)
        assert ln - sb[-1].src_offset <= 8192
        assert len(sb) <= (ln >> 12) + (ln >> 15) + 3
        for b in sb:
            assert b.plan is not None and b.plan.btype == blocks.BT_DYNAMIC
