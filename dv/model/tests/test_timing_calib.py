"""Calibration of the conveyor timing model (dv/model/timing, ``simulate_blocks``) against the
measurements the segment unit page gives ("Throughput and the segment conveyor"), all by
tb_compress_throughput and tb_compress_throughput_fixed on server: the former four-segment rule
(24,685 cycles), the conveyor split with priming at 8 B/cycle and no taper (22,873 cycles, with
its search ends) and the same split with huff = fixed (21,004 cycles). The model must stay
within 2 % of each and its search ends within 1 % of the measured ones; its figures are design
budgets, not results. Also checks the prime-forwarding read count and the lane limit."""

import os
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "timing"))

import blockrate as br  # noqa: E402
import conveyor as cv  # noqa: E402
import rate_rules as rr  # noqa: E402
from ampmodel.codes import Huff  # noqa: E402

N = 512 * 1024
# The split of the measured conveyor run (the rule's six segments of that release).
CONVEYOR = [(0, 93840, 0), (93840, 98896, 8192), (192736, 114904, 8192),
            (307640, 133120, 8192), (440760, 45904, 8192), (486664, 37624, 8192)]


@pytest.fixture(scope="module")
def conveyor_tokens():
    return br.exact_tokens(CONVEYOR)


def test_former_rule():
    bl = rr.exact_blocks(rr.FORMER, rr.no_taper)
    r = cv.simulate_blocks(rr.FORMER, bl, rr.MEASURED_DESIGN.at(max_inflight=1, gap=200,
                                                                 fixed_lanes=False))
    assert abs(r.cycles - 24685) < 0.02 * 24685, r.cycles
    measured = (14292, 16374, 18461, 20544)  # search ends after the first segment's start
    for s, m in zip(r.segs, measured):
        assert abs(s.search_end - 250 - m) < 0.01 * m, (s.search_end, m)


def test_conveyor_split_measured(conveyor_tokens):
    bl = [br.make_blocks(t, 16384, bounds_fn=rr.no_taper) for t in conveyor_tokens]
    r = cv.simulate_blocks(CONVEYOR, bl, rr.MEASURED_DESIGN)
    assert abs(r.cycles - 22873) < 0.02 * 22873, r.cycles
    assert [s.lane for s in r.segs] == [0, 1, 2, 3, 0, 1]
    for s, m in zip(r.segs, rr.MEASURED_CONVEYOR_ENDS):
        assert abs(s.search_end - m) < 0.01 * m, (s.search_end, m)
    # Every prime re-read without forwarding.
    assert abs(r.rd_bytes - (N + 5 * 8192)) < 64


def test_conveyor_split_fixed_measured(conveyor_tokens):
    bl = [br.make_blocks(t, 16384, huff=Huff.FIXED, bounds_fn=rr.no_taper)
          for t in conveyor_tokens]
    r = cv.simulate_blocks(CONVEYOR, bl, rr.MEASURED_DESIGN.at(cut_through=True))
    assert abs(r.cycles - 21004) < 0.02 * 21004, r.cycles


def test_forwarding_reads_and_lane_limit(conveyor_tokens):
    bl = [br.make_blocks(t, 16384) for t in conveyor_tokens]
    r = cv.simulate_blocks(CONVEYOR, bl, rr.DESIGN.at(dt=4))
    # Prime 8K: the job reads its source once (segment unit page, "Prime forwarding").
    assert abs(r.rd_bytes - N) < 64, r.rd_bytes
    assert r.fwd_bytes == 5 * 8192
    # A job with lanes = 2 holds at most two lanes.
    r2 = cv.simulate_blocks(CONVEYOR, bl, rr.DESIGN.at(dt=4, lanes=2))
    assert {s.lane for s in r2.segs} <= {0, 1}
    assert r2.cycles > r.cycles
