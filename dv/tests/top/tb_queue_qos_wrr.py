"""Weighted round robin inside one class (register map: QCTRL.WEIGHT, "Queue QoS").

Three queues of class 0 with WEIGHT 0, 1 and 3 (WEIGHT + 1 grants per round: shares 1/7, 2/7
and 4/7), each backlogged. "Queue QoS" states that over an interval in which queues of one class
are backlogged, their shares of fetched descriptors and of dispatched jobs are in the ratio of
their WEIGHT + 1. Two phases, each queue with 60 descriptors on one doorbell:

1. Compress jobs of 1 KiB on one lane (the compression lanes are the shared resource: every
   queue has jobs waiting in the descriptor cache). Share of completed jobs per queue over the
   interval from the 16th record of the phase to the record of the weight-3 queue's 52nd job
   (every queue still has posted jobs left at its end), against WEIGHT + 1 over the sum.
2. NOPs (no dispatch: the fetch share). Share of descriptors fetched per queue (read from the
   host memory's burst log of each ring) over the interval from the last doorbell's response to
   the AR of the fetch that reads the weight-3 queue's last descriptor.

Tolerance: each share within ``TOL`` = 0.06 (absolute) of its weight share; a round of 7
grants is 1/9 of the shortest window, and a queue's jobs in flight at either end of the window
shift its count by a few. Shares and counts are printed. Records are checked against the model
by the scoreboard; outputs byte for byte and by zlib.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.dvq_queues import burst_slots, now_ps, ring_reads, set_qos  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

TOL = 0.06
WEIGHTS = (0, 1, 3)
N_JOBS = 60


@pyuvm.test()
class TbQueueQosWrr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 2417, "rd_latency": 30, "wr_latency": 8}

    def check_shares(self, what, counts):
        total = sum(counts)
        wsum = sum(w + 1 for w in WEIGHTS)
        shares = [c / total for c in counts]
        want = [(w + 1) / wsum for w in WEIGHTS]
        self.log.info("%s: counts %s of %d, shares %s, weight shares %s (tolerance %.2f)", what,
                      counts, total, [round(s, 3) for s in shares], [round(w, 3) for w in want],
                      TOL)
        bad = [i for i in range(3) if abs(shares[i] - want[i]) > TOL]
        assert not bad, (f"{what}: shares {[round(s, 3) for s in shares]} against the weight "
                         f"shares {[round(w, 3) for w in want]} (tolerance {TOL})")

    async def compress_phase(self, jobs, queues):
        d = self.drv
        cases = {}
        for i, qs in enumerate(queues):
            cs = [jobs.compress(qs, casegen.KINDS["text"](3000 + 100 * i + j, 1024), Fmt.RAW,
                                Level.FAST, lanes=1, irq=0, name=f"q{qs.q} job {j}")
                  for j in range(N_JOBS)]
            entries = await d.post(qs, [c.desc for c in cs], doorbell=False)
            for c, e in zip(cs, entries):
                c.entry = e
            cases[qs.q] = cs
        for qs in queues:
            await d.doorbell(qs)
        await d.wait_idle(queues, timeout_cycles=400_000)
        all_cases = [c for cs in cases.values() for c in cs]
        jobs.check_all(all_cases)
        times = sorted(c.entry.t_record_ps for c in all_cases)
        t_lo = times[15]
        t_hi = cases[queues[2].q][N_JOBS - 8].entry.t_record_ps
        assert t_hi > t_lo, "window empty: the weight-3 queue finished before the 16th record"
        counts = [sum(1 for c in cases[qs.q] if t_lo < c.entry.t_record_ps <= t_hi)
                  for qs in queues]
        left = [sum(1 for c in cases[qs.q] if c.entry.t_record_ps > t_hi) for qs in queues]
        self.log.info("compress window %d cycles; jobs of each queue in it %s, left after it %s",
                      (t_hi - t_lo) // self.clocks.core_period_ps, counts, left)
        assert min(left) >= 8, f"a queue was not backlogged through the window: left {left}"
        self.check_shares("completed compress jobs", counts)

    async def nop_phase(self, queues):
        d = self.drv
        t0 = now_ps()
        entries = {}
        for qs in queues:
            entries[qs.q] = await d.post(qs, [d.nop(qs, irq=0) for _ in range(N_JOBS)],
                                         doorbell=False)
        for qs in queues:
            await d.doorbell(qs)
        t_all = now_ps()  # every queue is backlogged from the last doorbell's response on
        await d.wait_idle(queues, timeout_cycles=200_000)
        # Fetches per queue: (AR time, slots) of each ring read of the phase.
        fetches = {qs.q: [(b.t_addr, burst_slots(qs, b)) for b in ring_reads(self.mem, qs, t0)]
                   for qs in queues}
        q2 = queues[2]
        last_slot = entries[q2.q][-1].slot
        t_end = min(t for t, slots in fetches[q2.q] if last_slot in slots)
        t_lo = t_all
        counts = [sum(len(s) for t, s in fetches[qs.q] if t_lo <= t < t_end) for qs in queues]
        self.log.info("NOP fetch window %d cycles", (t_end - t_lo) // self.clocks.core_period_ps)
        self.check_shares("fetched NOP descriptors", counts)

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        nq = self.cfg.num_queues
        await d.enable()
        ids = (10, 20, 30) if nq >= 64 else (0, 1, 2)
        queues = []
        for q, w in zip(ids, WEIGHTS):
            qs = await d.setup_queue(q, 6, msi=False)
            await set_qos(self.reg, qs, 0, w)
            queues.append(qs)
        await self.compress_phase(jobs, queues)
        await self.nop_phase(queues)
