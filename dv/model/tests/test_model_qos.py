"""Self-test of the Queue QoS rule model (ampmodel.qos) against hand-worked cases of the register
map's rule ("Queue QoS")."""

import pytest
from ampmodel.qos import (QosArbiter, best_prefix, matching_starts, order_string, runs,
                          share_bounds)

A, B, C = 1, 5, 9
NAMES = {A: "A", B: "B", C: "C"}


def sequence(arb, requesting, count, n=1):
    return [arb.grant(requesting, n=n) for _ in range(count)]


def test_weighted_round_from_reset():
    # Credits 0 after reset: the first request reloads (A 1, B 2, C 4); round-robin from queue 0.
    arb = QosArbiter({A: 0, B: 1, C: 3})
    got = sequence(arb, [A, B, C], 21)
    assert order_string([(q, 1) for q in got], NAMES) == "ABCBCCC" * 3


def test_plain_round_robin_weight_zero():
    arb = QosArbiter({q: 0 for q in (2, 7, 11, 63)})
    assert sequence(arb, [2, 7, 11, 63], 8) == [2, 7, 11, 63] * 2


def test_round_robin_after_last_granted_with_holes():
    arb = QosArbiter({q: 0 for q in (3, 6, 9)})
    arb.last[0] = 6
    assert arb.grant([3, 6, 9]) == 9
    assert arb.grant([3, 6]) == 3  # after 9 wraps to 3
    # 3 and 9 have no credit, 6 has: no reload, 6 wins though 9 is next after 3 in number.
    assert arb.grant([6, 9]) == 6


def test_reload_only_when_no_requesting_queue_has_credit():
    arb = QosArbiter({A: 1, B: 1})
    arb.grant([A, B])  # reload, A: 1 left
    assert arb.credit == {A: 1, B: 2}
    # B alone requests and has credit: no reload, A keeps its credit.
    arb.grant([B])
    assert arb.credit == {A: 1, B: 1}
    arb.grant([B])
    assert arb.credit == {A: 1, B: 0}
    # B requests without credit, A has credit but does not request: reload.
    q, reload = arb.pick([B])
    assert (q, reload) == (B, True)
    arb.grant([B])
    assert arb.credit == {A: 2, B: 1}


def test_busy_queue_with_credit_blocks_reload():
    arb = QosArbiter({A: 0, B: 1})
    arb.grant([A, B])  # reload: A 1 -> 0, B 2
    arb.grant([B])     # B 1
    q, reload = arb.pick([A], busy=[B])
    assert (q, reload) == (None, False)  # A has no credit, B busy with credit: no grant
    q, reload = arb.pick([A], busy=[])
    assert (q, reload) == (A, True)


def test_strict_priority_and_class_change_at_reload():
    arb = QosArbiter({A: 0, B: 0, C: 0}, classes={A: 0, B: 0, C: 1})
    # Reset: every queue has taken class 0; the first reload takes the written classes.
    assert arb.grant([A, B, C]) == A
    assert arb.taken == {A: 0, B: 0, C: 1}
    assert arb.grant([A, B, C]) == C  # class 1 wins
    assert arb.grant([A, B, C]) == C  # class 1 reloads on its own
    assert arb.grant([A, B]) == B
    arb.set_qos(B, 1, 3)
    assert arb.taken[B] == 0 and arb.grant([A, B]) == A  # class 0 reload: B moves to class 1
    assert arb.taken[B] == 1
    # Class 1 now holds B (4 credits) and C (none): no reload, B after the wrap.
    assert arb.grant([A, B, C]) == B
    assert arb.credit[B] == 3


def test_fetch_credits_per_descriptor():
    arb = QosArbiter({A: 3, B: 0})
    assert arb.grant([A, B], n=3) == A  # reload, A 4 -> 1
    assert arb.grant([A, B], n=1) == B
    with pytest.raises(ValueError):
        arb.grant([A, B], n=2)  # A has 1 credit: a fetch takes at most its credits
    assert arb.grant([A, B], n=1) == A
    assert arb.credit == {A: 0, B: 0}


def test_matching_starts_accepts_rotations_and_rejects_skips():
    w = {A: 0, B: 1, C: 3}
    good = [(q, 1) for q in [B, C, C, C, A, B, C, B, C, C, C, A, B, C]]
    starts = matching_starts(w, good)
    assert starts, "a rotation of the rule's order must match some start"
    for last, cr in starts:
        assert cr[C] >= 1
    # The bring-up order of the defect: C granted four times in a row while B has credit.
    bad = [({"A": A, "B": B, "C": C}[ch], 1) for ch in "BBCCCCACCCCABABBCBBC"]
    assert not matching_starts(w, bad)
    k, _, _, exp = best_prefix(w, bad)
    assert 3 <= k < len(bad) and exp is not None and exp != bad[k][0]


def test_share_bounds_hold_for_the_rule():
    w = {A: 0, B: 1, C: 3, 12: 2}
    arb = QosArbiter(dict(w))
    seq = sequence(arb, list(w), 500)
    for lo in range(0, 60):
        for hi in (lo + 23, lo + 97, lo + 301):
            win = seq[lo:hi]
            for q, (exp, dev) in share_bounds(w, len(win)).items():
                assert abs(win.count(q) - exp) <= dev + 1e-9


def test_runs():
    assert runs([1, 1, 0, 1, 1, 1, 0, 0, 1]) == [(0, 2), (3, 6), (8, 9)]
    assert runs([1, 1, 0, 1, 1, 1], min_len=3) == [(3, 6)]
