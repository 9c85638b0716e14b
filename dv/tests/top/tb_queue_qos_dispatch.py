"""Dispatch and fetch order of the weighted round robin (register map, "Queue QoS").

The rule: among the requesting queues of the winning class that have credit, the next one in
round-robin order after the last granted queue wins; a dispatch grant consumes one credit, a
fetch grant one credit per descriptor fetched (at most the queue's credits); when no requesting
queue of the class has credit left, every queue of the class is reloaded with ``WEIGHT + 1``.
The rule's model is ``ampmodel.qos``.

Stimulus: four class-0 queues with ``WEIGHT`` 1, 3, 0 and 2 (queues 0 to 3 on bring-up; 0, 21,
42 and 63 on the server, so the round robin wraps over the whole queue range), each with
``ROUNDS * (WEIGHT + 1) + EXTRA`` raw stored-block decompress jobs of 500 to 1,000 bytes
(stateless); 100-cycle reads and write responses. The queues are enabled and their
descriptors and doorbells written while ``CONTROL.ENABLE`` is 0, then one ``CONTROL`` write
starts fetch for all of them in the same cycle. The descriptor cache (16 entries) is the shared
resource: a descriptor is fetched when a job has left the cache. With more than one inflate
lane (server), a class-1 queue posts one long job per extra lane (a 48 KiB text stream of
literals only, about one symbol per cycle), which class 1 dispatches first and which holds
those lanes while most of the class-0 jobs run: the class-0 jobs then go through one lane, one
at a time, so that a dispatch rarely falls just after another queue's (which holds that queue
out of the pick for a few cycles; such dispatches are not judged).

Dispatch is observed by the queue manager's ``JOB_DISPATCH`` debug output (queue manager page,
"Debug outputs": a job handed to a unit, pulse two cycles after the port handshake), cross-
checked against the inflate-lane port handshakes; a descriptor's arrival by ``JOB_CACHED``. The
queue manager page: a job whose predecessors have passed is offered 6 cycles after its
allocation, the next job of a queue 6 cycles after the previous one's handshake, and the grant
is 3 cycles before the handshake. A dispatch is *judged* when every other queue has its next
job cached at least ``MARGIN`` cycles before the dispatch's event and its previous dispatch
event at least ``MARGIN`` cycles before it: then every queue requested at the grant.

Fetch is observed on the fetch port's commands (``desc_rd``: a command of ``n`` descriptors per
issued fetch, 3 cycles after its grant when the command queue is empty). A fetch is judged when
every queue still has posted descriptors not yet fetched and the port's command valid was low
for ``FETCH_QUIET`` cycles before it: the command queue was empty, so the grant is 3 cycles
before the command, and no other fetch was granted in the cycles before (a grant is dropped in
stage C only when an issued fetch a few cycles ahead of it took the cache credit it was made
on, or for a loss of eligibility, which this test does not cause), so no queue was held out of
the arbitration.

Checks, on every run of consecutive judged grants (dispatch, then fetch): some starting state
of the rule (last granted queue, each queue's credit 0 .. WEIGHT + 1) gives exactly the observed
order (with the fetch sizes at most the credits); over each run of at least ``MIN_RUN`` grants
the counts (dispatches; fetched descriptors) are within the rule's bound
(``ampmodel.qos.share_bounds``: a part of a round at each end). The longest run must hold
``MIN_RUN`` grants (three rounds of 10), else the construction fails. Every job's record is
checked against the model by the scoreboard, its output against the stored bytes.
"""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.dvq_queues import set_qos  # noqa: E402
from ampmodel.codes import Fmt  # noqa: E402
from ampmodel.qos import best_prefix, order_string, runs, share_bounds  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from qos_watch import QosWatch  # noqa: E402

WEIGHTS = (1, 3, 0, 2)
QIDS = {"server": (0, 21, 42, 63), "bringup": (0, 1, 2, 3)}
ROUNDS = {"server": 10, "bringup": 10}
LONG_QID = 30  # class-1 queue of the long jobs (server)
LONG_BYTES = 48 * 1024
EXTRA = 6  # jobs per queue beyond the rounds (the cache's share at the end)
MARGIN = 24  # cycles, dispatch backlog (see the docstring)
FETCH_QUIET = 16  # cycles
MIN_RUN = 30  # three rounds of 10 grants
NAMES = "ABCD"


@pyuvm.test()
class TbQueueQosDispatch(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 4177, "rd_latency": 100, "wr_latency": 100}

    def check_runs(self, what, grants, judged, weights, names, credits_of):
        """Order and counts of every run of consecutive judged grants; returns problems."""
        problems = []
        spans = runs(judged, 2)
        longest = max((hi - lo for lo, hi in spans), default=0)
        print(f"[{self.cfg.name}] {what}: {len(grants)} grants, {sum(judged)} judged, runs "
              f"{[hi - lo for lo, hi in spans]}", flush=True)
        for lo, hi in spans:
            g = grants[lo:hi]
            k, last, cr, exp = best_prefix(weights, g)
            text = order_string(g, names)
            if k < len(g):
                problems.append(
                    f"{what}: grants {lo}..{hi - 1} ordered {text}: no starting state of the rule "
                    f"gives more than the first {k} (best start: last granted {names[last]}, "
                    f"credits { {names[q]: c for q, c in cr.items()} }, the rule grants "
                    f"{names[exp]} next, observed {names[g[k][0]]})")
                print(f"[{self.cfg.name}] {what} run {lo}..{hi - 1}: {text} (rule broken at {k})",
                      flush=True)
                continue
            print(f"[{self.cfg.name}] {what} run {lo}..{hi - 1}: {text} (rule: start last "
                  f"{names[last]}, credits { {names[q]: c for q, c in cr.items()} })", flush=True)
            if hi - lo < MIN_RUN:
                continue
            used = {q: 0 for q in weights}
            for q, n in g:
                used[q] += credits_of(n)
            total = sum(used.values())
            bounds = share_bounds(weights, total)
            bad = [q for q in weights if abs(used[q] - bounds[q][0]) > bounds[q][1] + 1e-9]
            print(f"[{self.cfg.name}] {what} run {lo}..{hi - 1}: counts "
                  f"{ {names[q]: used[q] for q in weights} } of {total}, rule "
                  f"{ {names[q]: round(bounds[q][0], 2) for q in weights} } +- "
                  f"{ {names[q]: round(bounds[q][1], 2) for q in weights} }", flush=True)
            if bad:
                problems.append(f"{what}: run {lo}..{hi - 1}: counts "
                                f"{ {names[q]: used[q] for q in weights} } outside the rule's "
                                f"bounds for {[names[q] for q in bad]}")
        if longest < MIN_RUN:
            problems.append(f"test construction: {what}: the longest run of judged grants has "
                            f"{longest}, fewer than {MIN_RUN}")
        return problems

    def dispatch_problems(self, watch, queues, cases, weights, names):
        n_jobs = {qs.q: len(cases[qs.q]) for qs in queues}
        job_of = {}
        for qs in queues:
            for k, c in enumerate(cases[qs.q]):
                job_of[c.desc.job_id] = (qs.q, k)
        cached = {}
        for t, q, jid in watch.cached_evts:
            if jid in job_of:
                assert job_of[jid][0] == q, f"JOB_CACHED of job {jid:#x} names queue {q}"
                assert jid not in cached, f"job {jid:#x}: two JOB_CACHED events"
                cached[jid] = t
        disp = [(t, q, jid) for t, q, jid, _ in watch.disp_evts if jid in job_of]
        lanes = {}
        for k, (_, _, jid, lane) in enumerate(e for e in watch.disp_evts if e[2] in job_of):
            lanes.setdefault(lane, []).append(k)
        print(f"[{self.cfg.name}] class-0 dispatches per inflate lane: "
              f"{ {l: len(v) for l, v in sorted(lanes.items())} }, first on each "
              f"{ {l: v[0] for l, v in sorted(lanes.items())} }", flush=True)
        assert len(disp) == len(job_of) == len(cached), (
            f"{len(disp)} JOB_DISPATCH and {len(cached)} JOB_CACHED events for {len(job_of)} jobs")
        hs = [q for _, q in watch.handshakes if q in n_jobs]
        assert hs == [q for _, q, _ in disp], (
            "the order of the JOB_DISPATCH events differs from the inflate-lane port handshakes")
        seen = {q: 0 for q in n_jobs}
        last_t = {q: None for q in n_jobs}
        grants, judged = [], []
        for t, q, jid in disp:
            assert job_of[jid] == (q, seen[q]), (
                f"queue {q}: job {jid:#x} dispatched as its job {seen[q]}, posted as "
                f"{job_of[jid][1]} (ring order)")
            ok = True
            for x in n_jobs:
                if x == q:
                    continue
                if seen[x] >= n_jobs[x]:
                    ok = False
                    continue
                nxt = cases[x][seen[x]].desc.job_id
                if cached[nxt] > t - MARGIN or (last_t[x] is not None and last_t[x] > t - MARGIN):
                    ok = False
            grants.append((q, 1))
            judged.append(ok)
            seen[q] += 1
            last_t[q] = t
        print(f"[{self.cfg.name}] dispatch order: {order_string(grants, names)}", flush=True)
        return self.check_runs("dispatch", grants, judged, weights, names, lambda n: n)

    def fetch_problems(self, watch, queues, cases, weights, names):
        posted = {qs.q: len(cases[qs.q]) for qs in queues}
        ring = {qs.q: qs for qs in queues}
        fetched = {q: 0 for q in posted}
        grants, judged = [], []
        for f in watch.fetches:
            q = next((x for x, qs in ring.items()
                      if qs.ring_base <= f.addr < qs.ring_base + 64 * qs.size), None)
            if q is None:
                continue
            qs = ring[q]
            slot = (f.addr - qs.ring_base) // 64
            n = f.nbytes // 64
            assert f.nbytes % 64 == 0 and 1 <= n <= 4, (
                f"queue {q}: fetch of {f.nbytes} bytes (1 to 4 descriptors)")
            assert slot == fetched[q] % qs.size, (
                f"queue {q}: fetch at slot {slot}, next descriptor to fetch {fetched[q]}")
            ok = f.quiet >= FETCH_QUIET and all(fetched[x] < posted[x] for x in posted)
            grants.append((q, n))
            judged.append(ok)
            fetched[q] += n
        assert fetched == posted, f"descriptors fetched {fetched}, posted {posted}"
        print(f"[{self.cfg.name}] fetch order: "
              f"{''.join(names[q] + (str(n) if n > 1 else '') for q, n in grants)}", flush=True)
        return self.check_runs("fetch", grants, judged, weights, names, lambda n: n)

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(4177)
        ids = QIDS[self.cfg.name]
        assert max(ids) < self.cfg.num_queues
        weights = dict(zip(ids, WEIGHTS))
        names = dict(zip(ids, NAMES))
        watch = QosWatch(self.env.dut, self.cfg.num_ilanes)
        await d.enable(False)
        queues = []
        for q in ids:
            qs = await d.setup_queue(q, 7, msi=False)
            await set_qos(self.reg, qs, 0, weights[q])
            queues.append(qs)
        long_cases = []
        if self.cfg.num_ilanes > 1:
            assert LONG_QID not in ids and LONG_QID < self.cfg.num_queues
            lq = await d.setup_queue(LONG_QID, 2, msi=False)
            await set_qos(self.reg, lq, 1, 0)
            for j in range(self.cfg.num_ilanes - 1):
                plain = casegen.KINDS["text"](6900 + j, LONG_BYTES)
                co = zlib.compressobj(6, zlib.DEFLATED, -15, 8, zlib.Z_HUFFMAN_ONLY)
                stream = co.compress(plain) + co.flush()
                long_cases.append(jobs.decompress(lq, stream, Fmt.RAW, plain=plain, irq=0,
                                                  name=f"q{LONG_QID} long job {j}"))
            for c, e in zip(long_cases, await d.post(lq, [c.desc for c in long_cases],
                                                     doorbell=False)):
                c.entry = e
            queues_all = queues + [lq]
        else:
            queues_all = list(queues)
        cases = {}
        for i, qs in enumerate(queues):
            cs = []
            for j in range((weights[qs.q] + 1) * ROUNDS[self.cfg.name] + EXTRA):
                plain = casegen.KINDS["text"](7000 + 200 * i + j, rng.randint(500, 1000))
                co = zlib.compressobj(0, zlib.DEFLATED, -15)
                stream = co.compress(plain) + co.flush()
                cs.append(jobs.decompress(qs, stream, Fmt.RAW, plain=plain, irq=0,
                                          name=f"q{qs.q} job {j}"))
            entries = await d.post(qs, [c.desc for c in cs], doorbell=False)
            for c, e in zip(cs, entries):
                c.entry = e
            cases[qs.q] = cs
        for qs in queues_all:
            await d.doorbell(qs)
        await d.enable()
        await d.wait_idle(queues_all, timeout_cycles=300_000)
        jobs.check_all([c for cs in cases.values() for c in cs] + long_cases)
        problems = self.dispatch_problems(watch, queues, cases, weights, names)
        problems += self.fetch_problems(watch, queues, cases, weights, names)
        for p in problems:
            self.log.error("%s", p)
        assert not problems, f"{len(problems)} problem(s); first: {problems[0]}"
