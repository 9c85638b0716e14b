"""Self-tests of the Huffman code construction, block planning and segment split of the compress
model: hand-computed cases from the compression algorithm page, an independent optimal-cost
Huffman (heap) for the unlimited trees, Kraft sums and canonical codes of every table."""

import heapq
import random

import pytest

from ampmodel import blocks, huffman, segments
from ampmodel.blocks import BT_DYNAMIC, BT_FIXED, BT_STORED, plan_block
from ampmodel.codes import Huff
from ampmodel.config import Config
from ampmodel.symbols import CL_ORDER, FIXED_LL_LEN, LENGTH_EXTRA, DIST_EXTRA

SRV = Config.server()
BU = Config.bringup()


def fib(n):
    out = [1, 1]
    while len(out) < n:
        out.append(out[-1] + out[-2])
    return out[:n]


def heap_cost(freqs):
    """Total bits of an optimal (unlimited) prefix code: the sum of the internal node weights
    of any Huffman tree, whatever its tie rule."""
    h = [f for f in freqs if f > 0]
    if len(h) < 2:
        return None
    heapq.heapify(h)
    total = 0
    while len(h) > 1:
        a = heapq.heappop(h)
        b = heapq.heappop(h)
        total += a + b
        heapq.heappush(h, a + b)
    return total


def assert_valid(lengths, lmax):
    codes = huffman.canonical_codes(lengths)
    assert huffman.check_code(lengths, codes, lmax) == []
    assert max(lengths) <= lmax


# ------------------------------------------------------------------------------------------------
# Code lengths
# ------------------------------------------------------------------------------------------------
def test_fewer_than_two_symbols():
    assert huffman.code_lengths([0] * 30, 15) == [1, 1] + [0] * 28
    f = [0] * 30
    f[0] = 7
    assert huffman.code_lengths(f, 15) == [1, 1] + [0] * 28
    f = [0] * 30
    f[5] = 3
    want = [0] * 30
    want[5] = want[0] = 1
    assert huffman.code_lengths(f, 15) == want
    f = [0] * 30
    f[29] = 1
    want = [0] * 30
    want[29] = want[0] = 1
    assert huffman.code_lengths(f, 15) == want


def test_hand_tree():
    # U = A(1) B(1) C(2) D(4): {A,B} -> n1(2); C(2) vs n1(2): the leaf; D(4) vs n1: n1;
    # n2 = C + n1 = 4; D(4) vs n2(4): the leaf. Depths D 1, C 2, A 3, B 3.
    f = [1, 1, 2, 4]
    assert huffman.tree_bl_count(f, huffman.sort_symbols(f)) == [0, 1, 1, 2]
    assert huffman.code_lengths(f, 15) == [3, 3, 2, 1]
    assert huffman.canonical_codes([3, 3, 2, 1]) == [0b110, 0b111, 0b10, 0b0]


def test_leaf_first_tie_rule():
    # A(1) B(1) -> n1(2); C(2) and D(2) tie with n1: leaves first, so n2 = C + D and the tree
    # is flat (all depth 2). Taking n1 first would give depths 1, 2, 3, 3.
    f = [1, 1, 2, 2]
    assert huffman.code_lengths(f, 15) == [2, 2, 2, 2]
    # Sort key (f, s): equal frequencies in symbol order; symbols 3 and 1 are the lightest.
    f = [5, 1, 5, 1, 5]
    assert huffman.sort_symbols(f) == [1, 3, 0, 2, 4]
    lengths = huffman.code_lengths(f, 15)
    assert lengths[1] == lengths[3] == 3 and sorted(lengths) == [2, 2, 2, 3, 3]


def test_annex_k3_hand():
    # bl_count 1, 1, 1, 2 at depths 1..4 limited to 3: i = 4, j = 2: depth 4 loses two,
    # depth 3 gains one and two, depth 2 loses one.
    assert huffman.limit_bl_count([0, 1, 1, 1, 2], 3) == [0, 1, 0, 4]
    assert huffman.limit_bl_count([0, 1, 1, 2], 3) == [0, 1, 1, 2]


def test_assignment_uses_bl_count_order():
    # Fibonacci weights make a chain; with LMAX 4 the limited bl_count is assigned to the
    # symbols in sort order, longest first.
    f = fib(7)  # 1 1 2 3 5 8 13
    unl = huffman.code_lengths(f, 15)
    assert unl == [6, 6, 5, 4, 3, 2, 1]
    lim = huffman.code_lengths(f, 4)
    assert_valid(lim, 4)
    bc = huffman.limit_bl_count(huffman.tree_bl_count(f, huffman.sort_symbols(f)), 4)
    order = huffman.sort_symbols(f)
    k = 0
    for length in range(4, 0, -1):
        for _ in range(bc[length]):
            assert lim[order[k]] == length
            k += 1


@pytest.mark.parametrize("n", [19, 20, 24, 30])
def test_fibonacci_15_bit_limit(n):
    f = fib(n) + [0] * (30 - n)
    tree = huffman.tree_bl_count(f, huffman.sort_symbols(f))
    assert len(tree) - 1 > 15  # the unlimited tree is deeper than 15
    lengths = huffman.code_lengths(f, 15)
    assert_valid(lengths, 15)
    assert max(lengths) == 15


def test_code_length_alphabet_7_bit_limit():
    f = fib(19)
    assert len(huffman.tree_bl_count(f, huffman.sort_symbols(f))) - 1 == 18
    lengths = huffman.code_lengths(f, 7)
    assert_valid(lengths, 7)
    assert max(lengths) == 7


def test_random_trees_against_heap():
    rng = random.Random(5)
    for it in range(400):
        n = rng.choice((19, 30, 286))
        used = rng.randint(2, n)
        f = [0] * n
        for s in rng.sample(range(n), used):
            f[s] = rng.choice((1, 1, 2, rng.randint(1, 50), rng.randint(1, 16000)))
        order = huffman.sort_symbols(f)
        tree = huffman.tree_bl_count(f, order)
        lmax = 7 if n == 19 else 15
        lengths = huffman.code_lengths(f, lmax)
        assert_valid(lengths, lmax)
        assert all((f[s] > 0) == (lengths[s] > 0) for s in range(n))
        if len(tree) - 1 <= lmax:
            # Unlimited: optimal cost, and lengths never increase with frequency.
            assert sum(f[s] * lengths[s] for s in range(n)) == heap_cost(f)
            for a, b in zip(order, order[1:]):
                assert lengths[a] >= lengths[b]


def test_canonical_codes_rfc_example():
    # RFC 1951, section 3.2.2: lengths (3, 3, 3, 3, 3, 2, 4, 4) for A..H.
    codes = huffman.canonical_codes([3, 3, 3, 3, 3, 2, 4, 4])
    assert codes == [0b010, 0b011, 0b100, 0b101, 0b110, 0b00, 0b1110, 0b1111]


def test_check_code_can_fail():
    assert huffman.check_code([1, 1, 1], [0, 1, 1], 15)  # oversubscribed
    assert huffman.check_code([2, 2, 2, 0], [0, 1, 2, 0], 15)  # incomplete
    assert huffman.check_code([1, 1], [1, 0], 15)  # not canonical
    assert huffman.check_code([16, 1], [0, 0], 15)  # too long


# ------------------------------------------------------------------------------------------------
# Run-length coding, HCLEN, header and costs
# ------------------------------------------------------------------------------------------------
def test_run_length_code_hand():
    rlc = blocks.run_length_code
    assert rlc([0] * 11) == [(18, 0, 7)]
    assert rlc([0] * 138) == [(18, 127, 7)]
    assert rlc([0] * 139) == [(18, 127, 7), (0, 0, 0)]
    assert rlc([0] * 141) == [(18, 127, 7), (17, 0, 3)]
    assert rlc([0] * 149) == [(18, 127, 7), (18, 0, 7)]
    assert rlc([0] * 10) == [(17, 7, 3)]
    assert rlc([0] * 3) == [(17, 0, 3)]
    assert rlc([0, 0]) == [(0, 0, 0), (0, 0, 0)]
    assert rlc([5] * 3) == [(5, 0, 0)] * 3
    assert rlc([5] * 4) == [(5, 0, 0), (16, 0, 2)]
    assert rlc([5] * 7) == [(5, 0, 0), (16, 3, 2)]
    assert rlc([5] * 8) == [(5, 0, 0), (16, 3, 2), (5, 0, 0)]
    assert rlc([5] * 10) == [(5, 0, 0), (16, 3, 2), (16, 0, 2)]
    assert rlc([5] * 9) == [(5, 0, 0), (16, 3, 2), (5, 0, 0), (5, 0, 0)]
    assert rlc([8, 8, 0, 0, 0, 7]) == [(8, 0, 0), (8, 0, 0), (17, 0, 3), (7, 0, 0)]


def test_hclen():
    ln = [0] * 19
    ln[16] = ln[17] = 1
    assert blocks.hclen_of(ln) == 4
    ln = [0] * 19
    ln[0] = ln[8] = 1
    assert blocks.hclen_of(ln) == 5
    ln[15] = 1
    assert blocks.hclen_of(ln) == 19
    ln = [0] * 19
    ln[1] = ln[18] = 1
    assert blocks.hclen_of(ln) == 18
    assert CL_ORDER.index(1) == 17


def test_stored_cost():
    # pos 0: 3 header bits, 5 padding bits, LEN/NLEN, bytes.
    assert blocks.stored_cost(0, 10) == 3 + 5 + 32 + 80
    assert blocks.stored_cost(5, 10) == 3 + 0 + 32 + 80
    assert blocks.stored_cost(6, 1) == 3 + 7 + 32 + 8
    assert blocks.stored_cost(7, 1) == 3 + 6 + 32 + 8


def _hist_from(lits=(), lens=(), dists=()):
    f_ll = [0] * 286
    f_d = [0] * 30
    for s in lits:
        f_ll[s] += 1
    for s in lens:
        f_ll[s] += 1
    for s in dists:
        f_d[s] += 1
    f_ll[256] += 1
    return f_ll, f_d


def test_plan_one_literal():
    f_ll, f_d = _hist_from(lits=[0x61])
    p = plan_block(f_ll, f_d, 1, Huff.DYNAMIC)
    # Two used symbols of length 1; no distance: symbols 0 and 1 of length 1.
    assert p.len_ll[0x61] == 1 and p.len_ll[256] == 1 and sum(p.len_ll) == 2
    assert p.len_d[:2] == [1, 1] and sum(p.len_d) == 2
    assert (p.hlit, p.hdist) == (257, 2)
    # cost_fixed: 3 + 8 ('a') + 7 (EOB).
    assert p.cost_fixed == 18
    assert plan_block(f_ll, f_d, 1, Huff.AUTO).btype == BT_FIXED
    assert p.btype == BT_DYNAMIC


def test_plan_cost_formulas():
    rng = random.Random(9)
    for it in range(200):
        f_ll = [0] * 286
        f_d = [0] * 30
        for _ in range(rng.randint(1, 3000)):
            f_ll[rng.randrange(286) if rng.random() < 0.3 else rng.randrange(256)] += 1
        nmatch = sum(f_ll[257:])
        for _ in range(nmatch):
            f_d[rng.randrange(rng.choice((1, 2, 30)))] += 1
        f_ll[256] += 1
        pos = rng.randrange(8)
        nbytes = rng.randint(1, 65535)
        p = plan_block(f_ll, f_d, nbytes, Huff.AUTO, pos)
        for lengths, lmax in ((p.len_ll, 15), (p.len_d, 15), (p.len_cl, 7)):
            assert_valid(lengths, lmax)
        xl = [0] * 257 + list(LENGTH_EXTRA)
        want_fixed = 3 + sum(f_ll[s] * (FIXED_LL_LEN[s] + xl[s]) for s in range(286)) + sum(
            f_d[s] * (5 + DIST_EXTRA[s]) for s in range(30))
        assert p.cost_fixed == want_fixed
        assert p.cost_stored == 3 + (8 - (pos + 3) % 8) % 8 + 32 + 8 * nbytes
        # The header after BTYPE is exactly cost_dynamic minus BTYPE/BFINAL and the data bits.
        data = sum(f_ll[s] * (p.len_ll[s] + xl[s]) for s in range(286)) + sum(
            f_d[s] * (p.len_d[s] + DIST_EXTRA[s]) for s in range(30))
        assert p.hdr_nbits == p.cost_dynamic - 3 - data
        assert p.hdr_nbits == 14 + 3 * p.hclen + sum(
            p.len_cl[s] + (0, 2, 3, 7)[max(0, s - 15)] for s, _, _ in p.rle)
        c = (p.cost_stored, p.cost_fixed, p.cost_dynamic)
        want = BT_STORED if c[0] < min(c[1:]) else BT_FIXED if c[1] <= c[2] else BT_DYNAMIC
        assert p.btype == want
        assert p.next_pos == (pos + (c[0], c[1], c[2])[p.btype]) % 8


def test_auto_tie_rules():
    assert blocks.choose_btype(Huff.AUTO, 100, 100, 100) == BT_FIXED
    assert blocks.choose_btype(Huff.AUTO, 99, 100, 100) == BT_STORED
    assert blocks.choose_btype(Huff.AUTO, 100, 101, 100) == BT_DYNAMIC
    assert blocks.choose_btype(Huff.AUTO, 100, 99, 100) == BT_FIXED
    assert blocks.choose_btype(Huff.DYNAMIC, 1, 1, 100) == BT_DYNAMIC
    assert blocks.choose_btype(Huff.FIXED, 1, 100, 1) == BT_FIXED


# ------------------------------------------------------------------------------------------------
# Segment split
# ------------------------------------------------------------------------------------------------
def test_segment_split_hand():
    # N = 131072, lanes 4, p = 32768: the first row that holds is (2, 1, 2) (65536 + 32768);
    # T = 163840, work[0] = 163840 * 512 >> 10 = 81920.
    segs = segments.segment_plan(131072, 4, 32768, SRV)
    assert [tuple(s) for s in segs] == [(0, 81920, 0), (81920, 49152, 32768)]
    # The target job: N = 524288, lanes 4, p = 8192: (19, 4, 8) needs 655360, (12, 7, 6)
    # holds (393216 + 57344), T = 565248; work = 565248 * (126, 194, 217, 250, 147) >> 10 =
    # 69552, 107088, 119784, 138000, 81144; the last segment the rest (41488).
    segs = segments.segment_plan(524288, 4, 8192, SRV)
    assert [tuple(s) for s in segs] == [(0, 69552, 0), (69552, 98896, 8192),
                                        (168448, 111592, 8192), (280040, 129808, 8192),
                                        (409848, 72952, 8192), (482800, 41488, 8192)]
    # Bring-up: r = 2, prime clamped to the 4 KiB window; (5, 2, 4) holds (163840 + 8192),
    # T = 536576, work[0] = 536576 * 205 >> 10 = 107420.
    segs = segments.segment_plan(524288, 4, 32768, BU)
    assert [tuple(s) for s in segs] == [(0, 107420, 0), (107420, 119568, 4096),
                                        (226988, 137908, 4096), (364896, 159392, 4096)]


def test_segment_count_rule():
    cnt = segments.segment_count
    assert cnt(65535, 0, 0, SRV) == 1 and cnt(65536, 0, 0, SRV) == 2
    assert cnt(65536, 0, 1, SRV) == 1 and cnt(65537, 0, 1, SRV) == 2
    assert cnt(131071, 0, 0, SRV) == 2 and cnt(131072, 0, 0, SRV) == 3
    assert cnt(163840, 0, 0, SRV) == 4 and cnt(163840, 2, 0, SRV) == 4
    assert cnt(360448, 4, 0, SRV) == 5 and cnt(360447, 4, 0, SRV) == 4
    assert cnt(393216, 4, 0, SRV) == 6 and cnt(393215, 4, 0, SRV) == 5
    assert cnt(622592, 4, 0, SRV) == 8 and cnt(622591, 4, 0, SRV) == 6
    assert cnt(655359, 4, 8192, SRV) == 6 and cnt(655360, 4, 8192, SRV) == 8
    assert cnt(491520, 2, 0, SRV) == 4 and cnt(1 << 20, 1, 0, SRV) == 1
    assert cnt(1 << 20, 4, 0, BU) == 4 and cnt(1 << 20, 0, 32768, BU) == 4
    # The prime term: 512 KiB with a 32 KiB prime gets four segments, not six.
    assert cnt(524288, 4, 32768, SRV) == 4 and cnt(524288, 4, 8192, SRV) == 6
    # No split: prime does not apply.
    assert segments.segment_plan(60000, 4, 32768, SRV) == [(0, 60000, 0)]
    assert segments.segment_plan(0, 4, 32768, SRV) == [(0, 0, 0)]


@pytest.mark.parametrize("cfg", [SRV, BU], ids=lambda c: c.name)
def test_segment_split_sweep(cfg):
    rng = random.Random(3)
    lengths = [65535, 65536, 65537, 131071, 131072, 131073, 524288, 1 << 20, (1 << 32) - 1]
    lengths += [rng.randint(65536, 1 << 24) for _ in range(300)]
    for n in lengths:
        for lanes in (0, 1, 2, 4):
            for prime in (0, 1, 4096, 8192, 32767, 32768):
                segs = segments.segment_plan(n, lanes, prime, cfg)
                k = len(segs)
                assert k == segments.segment_count(n, lanes, prime, cfg)
                assert k <= 2 * min(cfg.num_clanes, lanes or cfg.num_clanes)
                assert sum(s.seg_len for s in segs) == n
                assert segs[0].seg_start == 0 and segs[0].prime_len == 0
                for a, b in zip(segs, segs[1:]):
                    assert b.seg_start == a.seg_end
                    assert b.prime_len == min(prime, cfg.cwin_bytes) <= b.seg_start
                assert all(s.seg_len >= segments.SEG_MIN for s in segs) or k == 1
                if k > 1:
                    p = min(prime, cfg.cwin_bytes)
                    # Work (prime + own bytes) of segment i is its weight's share of T, but
                    # for the last.
                    t = n + (k - 1) * p
                    for i, s in enumerate(segs[:-1]):
                        assert s.prime_len + s.seg_len == (t * segments.WEIGHTS[k][i]) >> 10
