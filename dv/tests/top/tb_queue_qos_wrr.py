"""Weighted round robin inside one class (register map: QCTRL.WEIGHT, "Queue QoS").

Three queues of class 0 with WEIGHT 0, 1 and 3 (WEIGHT + 1 grants per round: shares 1/7, 2/7
and 4/7). "Queue QoS" states that over an interval in which queues of one class are backlogged,
their shares of fetched descriptors and of dispatched jobs are in the ratio of their
WEIGHT + 1. Two phases, each queue with ``N_JOBS`` = 60 descriptors on one doorbell (rings of
64):

1. Compress jobs of 1 KiB on one lane (the compression lanes and the 16-entry descriptor cache
   are the shared resources: a descriptor is fetched only when a job has left the cache). The
   descriptors and doorbells of all three queues are written while CONTROL.ENABLE is 0, so the
   three queues start fetching in the same cycle. A job's fetch is the ring read burst that
   covers its descriptor and its dispatch the AR of its first source read (host memory burst
   log). Window: from the 16th dispatch of the phase (the cache has filled) to the AR of the
   fetch that reads the last descriptor of the first queue to have all its descriptors
   fetched, so every queue has posted, unfetched descriptors through the window (fetch
   backlog, exact). The share of fetched descriptors in the window is checked.
   Dispatch shares are printed, not checked: the cache holds each queue's jobs in the ratio of
   the fetch shares, so the weight-0 queue has about two of the 16 entries and at many
   dispatches no job waiting; the dispatches in the window, those at which a queue had no
   waiting job (a job whose descriptor had returned ``MARGIN`` cycles before that dispatch's
   source read and whose own source read comes after it) and the shares are printed.
2. NOPs (no dispatch: the fetch share). Window: from the last doorbell's response to the AR of
   the fetch that reads the last descriptor of the first queue to have all its descriptors
   fetched (every queue backlogged at fetch through it). Share of descriptors fetched.
3. Dispatch shares, checked, for class 0 and then class 1 (the same three queues, CLASS set
   to 1): ``N_JOBS`` zlib decompress jobs per queue (stateless, ``first``), posted while
   CONTROL.ENABLE is 0. A decompress job is handed over as soon as an inflate lane is free, so
   its dispatch grant is a few cycles before its handshake on the queue manager's inflate-lane
   port (``ijob[l]``, sampled every core cycle: its ``qid``; a queue's jobs are dispatched in
   ring order, so its k-th handshake is its k-th job). A queue is backlogged at a dispatch when
   its oldest job not yet dispatched had its descriptor returned (last R beat of the ring read
   that covers it) at least ``MARGIN`` cycles before that dispatch's handshake (the page: a job
   is offered 6 cycles after its allocation, the grant is 3 cycles before the handshake). The
   window is the longest run of consecutive dispatches at each of which every queue is
   backlogged; it must hold at least ``MIN_DISP`` dispatches (four rounds), else the
   construction fails. Check, from the WRR rule alone: every round gives each backlogged queue
   exactly WEIGHT + 1 grants, and a window is whole rounds plus a part of a round at each end,
   in which queue i gets between max(0, A - (W - w_i)) and min(A, w_i) of A grants (w_i =
   WEIGHT + 1, W their sum), so over G dispatches its count differs from G * w_i / W by at most
   ``2 * w_i * (1 - w_i / W)``.

Tolerance: each share within ``TOL`` = 0.06 (absolute) of its weight share; a round of 7
grants is a small part of each window (the window lengths in grants are printed and a window of
fewer than ``MIN_GRANTS`` grants fails the construction), and a queue's grants at either end of
the window shift its count by a few. Shares and counts are printed. Records are checked against
the model by the scoreboard; outputs byte for byte and by zlib.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import zlib  # noqa: E402

import casegen  # noqa: E402
import cocotb  # noqa: E402
from cocotb.triggers import ReadOnly, RisingEdge  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampenv.dvq_queues import burst_slots, now_ps, ring_reads, set_qos  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

TOL = 0.06
WEIGHTS = (0, 1, 3)
N_JOBS = 60
MARGIN = 32  # cycles, dispatch backlog (see the docstring)
MIN_GRANTS = 49  # seven rounds of 7 grants
MIN_DISP = 28  # four rounds of 7 dispatch grants


def slot_fetches(mem, qs, since_ps):
    """Ring slot -> the first read burst since ``since_ps`` that covers it."""
    out = {}
    for b in sorted(ring_reads(mem, qs, since_ps), key=lambda b: b.t_addr):
        for s in burst_slots(qs, b):
            out.setdefault(s, b)
    return out


class DispatchWatch:
    """Handshakes of the queue manager's inflate-lane ports (``ijob[l]``): (time in ps, qid)."""

    def __init__(self, dut, lanes):
        try:
            self.sig = [(dut.ijob[l].valid, dut.ijob[l].ready, dut.ijob[l].qid)
                        for l in range(lanes)]
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"cannot reach ijob[] at the top level: {exc}")
        self.clk = dut.core_clk_i
        self.seen = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            for v, r, q in self.sig:
                if int(v.value) and int(r.value):
                    self.seen.append((now_ps(), int(q.value)))


@pyuvm.test()
class TbQueueQosWrr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_500_000, "seed": 2417, "rd_latency": 30, "wr_latency": 8}

    def cycles(self, ps):
        return ps // self.clocks.core_period_ps

    def check_shares(self, what, counts):
        total = sum(counts)
        wsum = sum(w + 1 for w in WEIGHTS)
        assert total >= MIN_GRANTS, (f"test construction: {what}: {total} grants in the window, "
                                     f"fewer than {MIN_GRANTS}")
        shares = [c / total for c in counts]
        want = [(w + 1) / wsum for w in WEIGHTS]
        self.log.info("%s: counts %s of %d, shares %s, weight shares %s (tolerance %.2f)", what,
                      counts, total, [round(s, 3) for s in shares], [round(w, 3) for w in want],
                      TOL)
        bad = [i for i in range(3) if abs(shares[i] - want[i]) > TOL]
        assert not bad, (f"{what}: shares {[round(s, 3) for s in shares]} against the weight "
                         f"shares {[round(w, 3) for w in want]} (tolerance {TOL})")

    def fetch_window_end(self, queues, fetch_of, entries):
        """AR of the fetch that reads the last descriptor of the first queue fetched out."""
        ends = []
        for qs in queues:
            last = entries[qs.q][-1].slot
            assert last in fetch_of[qs.q], f"queue {qs.q}: its last descriptor was never read"
            ends.append(fetch_of[qs.q][last].t_addr)
        return min(ends), ends

    async def compress_phase(self, jobs, queues):
        d = self.drv
        t0 = now_ps()
        cases = {}
        for i, qs in enumerate(queues):
            cs = [jobs.compress(qs, casegen.KINDS["text"](3000 + 100 * i + j, 1024), Fmt.RAW,
                                Level.FAST, lanes=1, irq=0, name=f"q{qs.q} job {j}")
                  for j in range(N_JOBS)]
            entries = await d.post(qs, [c.desc for c in cs], doorbell=False)
            for c, e in zip(cs, entries):
                c.entry = e
            cases[qs.q] = cs
        await d.enable(False)
        for qs in queues:
            await d.doorbell(qs)
        await d.enable()
        await d.wait_idle(queues, timeout_cycles=400_000)
        all_cases = [c for cs in cases.values() for c in cs]
        jobs.check_all(all_cases)
        m = MARGIN * self.clocks.core_period_ps
        # Dispatch (first source AR) and fetch (ring burst covering the slot) of every job.
        fetch_of = {qs.q: slot_fetches(self.mem, qs, t0) for qs in queues}
        disp, fret = {}, {}
        for qs in queues:
            for c in cases[qs.q]:
                bs = self.mem.reads_in(c.src, c.src + len(c.data), since_ps=t0)
                assert bs, f"{c.name}: no source read seen"
                disp[id(c)] = min(b.t_addr for b in bs)
                b = fetch_of[qs.q].get(c.entry.slot)
                assert b is not None and b.t_data is not None, (
                    f"{c.name}: the read of its descriptor was not seen")
                fret[id(c)] = b.t_data
        times = sorted(disp.values())
        t_lo = times[15]
        t_hi, ends = self.fetch_window_end(queues, fetch_of,
                                           {q: [c.entry for c in cs] for q, cs in cases.items()})
        self.log.info("compress window %d..%d cycles (%d cycles); last-descriptor fetch of each "
                      "queue at %s cycles", self.cycles(t_lo), self.cycles(t_hi),
                      self.cycles(t_hi - t_lo), [self.cycles(t) for t in ends])
        assert t_hi > t_lo, "test construction: a queue was fetched out before the 16th dispatch"
        fcounts = [sum(1 for c in cases[qs.q] if t_lo <= fetch_of[qs.q][c.entry.slot].t_addr < t_hi)
                   for qs in queues]
        self.check_shares("fetched compress descriptors", fcounts)
        # Dispatches: printed (see the docstring).
        order = sorted(((disp[id(c)], qx.q) for qx in queues for c in cases[qx.q]
                        if t_lo <= disp[id(c)] < t_hi), key=lambda x: x[0])
        dry = sum(1 for tx, qx in order
                  if not all(any(fret[id(c)] + m <= tx < disp[id(c)] for c in cases[qs.q])
                             for qs in queues if qs.q != qx))
        dcounts = [sum(1 for _, q in order if q == qs.q) for qs in queues]
        self.log.info("dispatched compress jobs in the window (printed, not checked): counts %s "
                      "of %d, shares %s; %d dispatches with another queue not waiting", dcounts,
                      len(order), [round(c / max(len(order), 1), 3) for c in dcounts], dry)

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
        fetch_of = {qs.q: slot_fetches(self.mem, qs, t0) for qs in queues}
        t_end, ends = self.fetch_window_end(queues, fetch_of, entries)
        assert t_end > t_all, "test construction: a queue was fetched out before the last doorbell"
        counts = [sum(1 for e in entries[qs.q] if t_all <= fetch_of[qs.q][e.slot].t_addr < t_end)
                  for qs in queues]
        self.log.info("NOP fetch window %d cycles; last-descriptor fetch of each queue at %s "
                      "cycles", self.cycles(t_end - t_all), [self.cycles(t) for t in ends])
        self.check_shares("fetched NOP descriptors", counts)

    async def dispatch_phase(self, jobs, queues, watch, qclass):
        """Dispatch shares over a window of backlogged dispatches (see the docstring)."""
        d = self.drv
        for qs in queues:
            await set_qos(self.reg, qs, qclass, qs.weight)
        t0 = now_ps()
        n_seen = len(watch.seen)
        cases = {}
        for i, qs in enumerate(queues):
            cs = []
            for j in range(N_JOBS):
                plain = casegen.KINDS["text"](5000 + 100 * i + j + 1000 * qclass, 1200)
                cs.append(jobs.decompress(qs, zlib.compress(plain, 6), Fmt.ZLIB, plain=plain,
                                          irq=0, name=f"class {qclass} q{qs.q} inflate {j}"))
            entries = await d.post(qs, [c.desc for c in cs], doorbell=False)
            for c, e in zip(cs, entries):
                c.entry = e
            cases[qs.q] = cs
        await d.enable(False)
        for qs in queues:
            await d.doorbell(qs)
        await d.enable()
        await d.wait_idle(queues, timeout_cycles=600_000)
        jobs.check_all([c for cs in cases.values() for c in cs])
        disp = sorted(watch.seen[n_seen:])
        qids = [qs.q for qs in queues]
        for qs in queues:
            n = sum(1 for _, q in disp if q == qs.q)
            assert n == N_JOBS, f"class {qclass}: queue {qs.q}: {n} dispatches seen, {N_JOBS} jobs"
        fetch_of = {qs.q: slot_fetches(self.mem, qs, t0) for qs in queues}
        ret = {}
        for qs in queues:
            ret[qs.q] = []
            for c in cases[qs.q]:
                b = fetch_of[qs.q].get(c.entry.slot)
                assert b is not None and b.t_data is not None, (
                    f"{c.name}: the read of its descriptor was not seen")
                ret[qs.q].append(b.t_data)
        m = MARGIN * self.clocks.core_period_ps
        done = {q: 0 for q in qids}  # jobs of each queue dispatched before the current one
        backlog = []
        for t, q in disp:
            ok = all(done[x] < N_JOBS and ret[x][done[x]] + m <= t for x in qids if x != q)
            backlog.append(ok)
            done[q] += 1
        # Longest run of consecutive backlogged dispatches.
        best = (0, 0)
        k = 0
        while k < len(disp):
            if not backlog[k]:
                k += 1
                continue
            e = k
            while e < len(disp) and backlog[e]:
                e += 1
            if e - k > best[1] - best[0]:
                best = (k, e)
            k = e
        lo, hi = best
        g = hi - lo
        counts = [sum(1 for _, q in disp[lo:hi] if q == x) for x in qids]
        wt = [w + 1 for w in WEIGHTS]
        wsum = sum(wt)
        bounds = [2 * w * (1 - w / wsum) for w in wt]
        span = self.cycles(disp[hi - 1][0] - disp[lo][0]) if g else 0
        print(f"[{self.cfg.name}] class {qclass} dispatch: {len(disp)} dispatches, "
              f"{sum(1 for b in backlog if not b)} with a queue not backlogged; window "
              f"{lo}..{hi} ({g} dispatches, {span} cycles): counts {counts}, expected "
              f"{[round(g * w / wsum, 2) for w in wt]}, bounds +-{[round(b, 2) for b in bounds]}",
              flush=True)
        assert g >= MIN_DISP, (f"test construction: class {qclass}: the longest run of "
                               f"backlogged dispatches has {g} dispatches, fewer than {MIN_DISP}")
        bad = [i for i in range(len(qids)) if abs(counts[i] - g * wt[i] / wsum) > bounds[i]]
        assert not bad, (f"class {qclass}: dispatch counts {counts} over {g} backlogged "
                         f"dispatches, WRR rule {[round(g * w / wsum, 2) for w in wt]} "
                         f"+- {[round(b, 2) for b in bounds]}")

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
        watch = DispatchWatch(self.env.dut, self.cfg.num_ilanes)
        await self.compress_phase(jobs, queues)
        await self.nop_phase(queues)
        for qclass in (0, 1):
            await self.dispatch_phase(jobs, queues, watch, qclass)
