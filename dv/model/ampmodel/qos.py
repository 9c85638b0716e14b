"""Queue QoS: the arbitration rule of the register map ("Queue QoS").

Two places pick among queues, descriptor fetch and dispatch, each with a credit state of its
own and the same rule:

- A request of class 1 always wins over a request of class 0 (strict priority).
- Each queue has a credit count, loaded with ``WEIGHT + 1`` at the start of a round. Among the
  requesting queues of the winning class that have credit, the next one in round-robin order
  (queue number, cyclic) after the last granted queue of that class wins.
- A dispatch grant consumes one credit; a fetch grant consumes one credit per descriptor
  fetched, and a fetch takes at most as many descriptors as the queue has credits.
- When no requesting queue of the class has credit left, every queue of that class is
  reloaded with ``WEIGHT + 1`` (a new round) in the same cycle. A queue that is *busy* (the
  queue manager page: a granted queue still in the pipeline between its grant and its use)
  and has credit also keeps its class from being reloaded.
- A change of CLASS or WEIGHT takes effect at the queue's next reload.

``QosArbiter`` is one such credit state. ``grant(requesting, busy, n)`` makes one grant that is
used (``n`` credits), as the rule counts grants: a pick that is dropped before its use is not a
grant of the rule and is not given to the model. ``matching_starts`` and ``best_prefix`` compare
an observed sequence of grants, made while a fixed set of queues requested at every grant, with
the rule from every starting state (credits and last granted queue), for observations that
begin after the start of traffic. ``share_bounds`` gives the counts a window of backlogged
grants allows.
"""

from dataclasses import dataclass, field
from itertools import product
from typing import Dict, Iterable, List, Optional, Sequence, Tuple


@dataclass
class QosArbiter:
    """Credit state of one arbiter (fetch or dispatch) over the queues in ``weights``.

    ``weights[q]`` and ``classes[q]`` are the queue's QCTRL.WEIGHT and QCTRL.CLASS as last
    written (``set_qos``); ``taken[q]`` is the class and ``credit[q]`` the credit of its last
    reload (0 after reset, so the first request reloads). ``last[c]`` is the last granted queue
    of class ``c`` (None after reset: the round-robin order then starts at queue 0).
    """

    weights: Dict[int, int]
    classes: Dict[int, int] = None
    credit: Dict[int, int] = None
    taken: Dict[int, int] = None
    last: Dict[int, Optional[int]] = field(default_factory=lambda: {0: None, 1: None})

    def __post_init__(self):
        for q, w in self.weights.items():
            if not 0 <= w <= 15:
                raise ValueError(f"queue {q}: WEIGHT {w} outside 0..15")
        if self.classes is None:
            self.classes = {q: 0 for q in self.weights}
        if self.credit is None:
            self.credit = {q: 0 for q in self.weights}
        if self.taken is None:
            self.taken = {q: 0 for q in self.weights}

    def set_qos(self, q: int, qclass: int, weight: int) -> None:
        """A QCTRL write: takes effect at the queue's next reload."""
        self.classes[q] = qclass
        self.weights[q] = weight

    def winning_class(self, requesting: Iterable[int]) -> Optional[int]:
        req = [q for q in requesting]
        if not req:
            return None
        return 1 if any(self.taken[q] == 1 for q in req) else 0

    def pick(self, requesting: Iterable[int], busy: Iterable[int] = ()) -> Tuple[Optional[int],
                                                                              bool]:
        """(winner or None, reload) for one cycle's requests, without changing the state."""
        req = set(requesting)
        unknown = (req | set(busy)) - set(self.weights)
        if unknown:
            raise ValueError(f"queues {sorted(unknown)} are not in the arbiter")
        c = self.winning_class(req)
        if c is None:
            return None, False
        members = [q for q in self.weights if self.taken[q] == c]
        holders = (req | set(busy)) & set(members)
        reload = not any(self.credit[q] > 0 for q in holders)
        cand = sorted(q for q in req if self.taken[q] == c and (reload or self.credit[q] > 0))
        if not cand:
            return None, reload
        last = self.last[c]
        after = [q for q in cand if last is None or q > last]
        return (after[0] if after else cand[0]), reload

    def grant(self, requesting: Iterable[int], busy: Iterable[int] = (), n: int = 1) -> int:
        """One used grant: reload if the rule says so, pick, take ``n`` credits (saturating).

        Returns the granted queue; raises if nothing can be granted. ``n`` must not exceed the
        winner's credit (the fetch rule); a dispatch grant has ``n = 1``.
        """
        q, reload = self.pick(requesting, busy)
        if q is None:
            raise ValueError("no queue can be granted")
        c = self.taken[q]
        if reload:
            self.reload(c)
        if not 1 <= n <= self.credit[q]:
            raise ValueError(f"queue {q}: {n} credits used of {self.credit[q]}")
        self.credit[q] -= n
        self.last[c] = q
        return q

    def reload(self, c: int) -> None:
        for q in self.weights:
            if self.taken[q] == c:
                self.credit[q] = self.weights[q] + 1
                self.taken[q] = self.classes[q]


def _starts(weights: Dict[int, int]):
    qs = sorted(weights)
    for last in qs:
        for creds in product(*[range(weights[q] + 2) for q in qs]):
            yield last, dict(zip(qs, creds))


def run_from(weights: Dict[int, int], last: int, credit: Dict[int, int],
             grants: Sequence[Tuple[int, int]]) -> int:
    """Grants of ``grants`` ((queue, credits used) pairs, every queue of ``weights`` requesting,
    one class) that the rule reproduces from the state (last granted queue, credits); the count
    of leading grants matched."""
    arb = QosArbiter(dict(weights), credit=dict(credit))
    arb.last[0] = last
    req = list(weights)
    for k, (q, n) in enumerate(grants):
        want, reload = arb.pick(req)
        if want != q:
            return k
        if reload:
            arb.reload(0)
        if not 1 <= n <= arb.credit[q]:
            return k
        arb.credit[q] -= n
        arb.last[0] = q
    return len(grants)


def matching_starts(weights: Dict[int, int], grants: Sequence[Tuple[int, int]]):
    """Every starting state (last granted queue, credits 0 .. WEIGHT + 1 of each queue) from which
    the rule gives exactly ``grants`` with all queues of ``weights`` requesting (one class)."""
    return [(last, cr) for last, cr in _starts(weights)
            if run_from(weights, last, cr, grants) == len(grants)]


def best_prefix(weights: Dict[int, int], grants: Sequence[Tuple[int, int]]):
    """(k, last, credits, expected): the longest prefix of ``grants`` that some starting state
    reproduces, that state, and the queue the rule grants next from it (None if all match)."""
    best = (-1, None, None)
    for last, cr in _starts(weights):
        k = run_from(weights, last, cr, grants)
        if k > best[0]:
            best = (k, last, cr)
        if k == len(grants):
            break
    k, last, cr = best
    expected = None
    if k < len(grants):
        arb = QosArbiter(dict(weights), credit=dict(cr))
        arb.last[0] = last
        for q, n in grants[:k]:
            arb.grant(list(weights), n=n)
        expected, _ = arb.pick(list(weights))
    return k, last, cr, expected


def share_bounds(weights: Dict[int, int], total: int) -> Dict[int, Tuple[float, float]]:
    """Per queue (expected count, allowed deviation) over ``total`` consecutive credits used
    while every queue requests: every round gives queue i exactly w_i = WEIGHT + 1, and a window
    is whole rounds plus a part of a round at each end, in which queue i gets between
    max(0, A - (W - w_i)) and min(A, w_i) of A credits, so its count differs from
    total * w_i / W by at most 2 * w_i * (1 - w_i / W)."""
    w = {q: x + 1 for q, x in weights.items()}
    wsum = sum(w.values())
    return {q: (total * w[q] / wsum, 2 * w[q] * (1 - w[q] / wsum)) for q in w}


def order_string(grants: Sequence[Tuple[int, int]], names: Dict[int, str]) -> str:
    return "".join(names[q] for q, _ in grants)


def runs(flags: Sequence[bool], min_len: int = 1) -> List[Tuple[int, int]]:
    """Maximal runs [lo, hi) of consecutive True flags, at least ``min_len`` long."""
    out = []
    k = 0
    while k < len(flags):
        if not flags[k]:
            k += 1
            continue
        e = k
        while e < len(flags) and flags[e]:
            e += 1
        if e - k >= min_len:
            out.append((k, e))
        k = e
    return out
