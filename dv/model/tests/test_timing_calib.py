"""Calibration of the conveyor timing model (dv/model/timing) against the two measurements the
segment unit page gives ("Throughput and the segment conveyor"): the former four-segment rule
(24,685 cycles) and the conveyor split on the RTL with priming at 8 B/cycle and the former last
block (22,873 cycles), both by tb_compress_throughput on server. The model must stay within 2 %
of each; its figures are design budgets, not results."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "timing"))

import conveyor as cv  # noqa: E402
from ampmodel import segments  # noqa: E402
from ampmodel.config import Config  # noqa: E402

N = 512 * 1024
FORMER = [(0, 112640, 0), (112640, 120832, 8192), (233472, 137216, 8192), (370688, 153600, 8192)]


def test_former_rule():
    tm = cv.SERVER.at(prime_rate=8, delay=2800, max_inflight=1, gap=200, ratio=289828 / N)
    r = cv.simulate(FORMER, tm)
    assert abs(r.cycles - 24685) < 0.02 * 24685, r.cycles


def test_conveyor_split_former_lane_rates():
    segs = [tuple(s) for s in segments.segment_plan(N, 4, 8192, Config.server())]
    assert len(segs) == 6
    tm = cv.SERVER.at(prime_rate=8, delay=2800, gap=0, ratio=289903 / N, fixed_lanes=True)
    r = cv.simulate(segs, tm)
    assert abs(r.cycles - 22873) < 0.02 * 22873, r.cycles
    assert [s.lane for s in r.segs] == [0, 1, 2, 3, 0, 1]
