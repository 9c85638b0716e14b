"""One queue-abort round under traffic, shared by tb_queue_abort and tb_queue_abort_err.

The register map ("Abort") is the specification: a QCTRL write with ABORT = 1 stops the queue's
fetch at once; every job of the queue in the descriptor cache is cancelled (jobs handed to a unit
stop, their reads drain in the read DMA and each AXI ID is freed only after its burst's last
beat), each gets an ABORTED record in ring order (or keeps its own record when it completed
before the abort reached it); when no job of the queue is left in the cache, hardware clears
ABORT and ENABLE, QHEAD is one past the last fetched descriptor and descriptors posted but not
fetched stay in the ring; software restarts the queue by setting ENABLE. Other queues continue.

``AbortRound.run`` posts on the aborted queue A a split compress job (two segments), two inflate
jobs, compress jobs on one lane and NOPs, and on queues B and C compress, inflate and NOP jobs;
it writes ABORT while the split job's source reads are outstanding (long, jittered read latency,
reads returned out of order across IDs), posts more jobs on B and C at once (so that their reads
take AXI IDs that the aborted jobs' bursts held), and descriptors on A after the ABORT write.

Checks of the round:

- every record of A is in ring order (scoreboard) and is the model's record or ABORTED/ABORTED
  (``JobResult.abort_mismatches``); at least one is ABORTED;
- QCTRL.ABORT and QCTRL.ENABLE read 0 within a time-out; QSTATUS.BUSY is 0 then; QHEAD is one
  past the last descriptor of A read from its ring; every fetched job of A has its record then
  and no descriptor posted after the ABORT write was read;
- no source read (AR) and no destination write (AW) of a job with an ABORTED record starts later
  than ``STOP_CYCLES`` after the ABORT write's response; nothing is written past any
  destination's capacity; the host memory's access policy holds throughout;
- every record of B and C matches the model byte for byte, their outputs match the model and
  inflate with Python's zlib (a stale beat of an aborted burst reaching a new owner of its ID
  would show here);
- construction: at the ABORT write, reads of A's split job were outstanding, and afterwards a
  burst of another job reused the AXI ID of such a burst after that burst's last beat;
- after the abort, setting ENABLE runs the descriptors left in A's ring and a new job on A,
  which complete with the model's records.

The round runs in four steps, ``start`` (post the jobs, write ABORT), ``finish`` (the checks
above up to the construction), ``check_construction`` and ``restart``; a subclass that places
errors (tb_queue_abort_err) overrides ``start`` and ``check_construction``.
"""

import zlib
from types import SimpleNamespace

import casegen
from ampenv import regs
from ampenv.dvq_queues import (QCTRL_ABORT, check_dest, fetched_slots, now_ps, ring_reads,
                               write_qctrl)
from ampmodel.codes import Fmt, Level
from ampmodel.completion import is_aborted
from ampmodel.job import JobResult
from compress_jobs import JobFactory
from inflate_streams import check_valid, zlib_stream

STOP_CYCLES = 2000  # after the ABORT write: no new source read or destination write
SPLIT_BYTES = 72 * 1024  # two segments of at least 32 KiB each in both configurations


class AbortRound:
    def __init__(self, test, qa, qb, qc, k: int):
        self.t = test
        self.jobs = JobFactory(test)
        self.qa, self.qb, self.qc = qa, qb, qc
        self.k = k
        self.log = test.log
        self.period = test.clocks.core_period_ps

    # Stimulus ---------------------------------------------------------------------------------
    def inflate(self, qs, seed, n, fmt, name):
        plain = casegen.KINDS["text"](seed, n)
        s = zlib_stream(plain, 6, zlib.Z_DEFAULT_STRATEGY, fmt)
        check_valid(s, plain, fmt, name)
        return self.jobs.decompress(qs, s, fmt, plain=plain, name=name)

    def compress(self, qs, seed, n, fmt, name, lanes=1, kind="mixed", **kw):
        return self.jobs.compress(qs, casegen.KINDS[kind](seed, n), fmt, Level.FAST,
                                  lanes=lanes, name=name, **kw)

    def a_jobs(self):
        k = self.k
        split = self.compress(self.qa, 100 + k, SPLIT_BYTES, Fmt.ZLIB, f"A{k} split", lanes=2,
                              prime=4096)
        self.split = split
        cases = [split,
                 self.inflate(self.qa, 110 + k, 24000, Fmt.ZLIB, f"A{k} inflate 1"),
                 self.compress(self.qa, 120 + k, 8192, Fmt.GZIP, f"A{k} compress 1"),
                 None,
                 self.inflate(self.qa, 130 + k, 16000, Fmt.GZIP, f"A{k} inflate 2"),
                 self.compress(self.qa, 140 + k, 2048, Fmt.RAW, f"A{k} compress 2"),
                 None]
        return cases

    def other_jobs(self, qs, tag, seed):
        return [self.compress(qs, seed, 4096, Fmt.GZIP, f"{tag} compress 1"),
                self.inflate(qs, seed + 1, 8000, Fmt.ZLIB, f"{tag} inflate"),
                None,
                self.compress(qs, seed + 2, 3000, Fmt.RAW, f"{tag} compress 2", kind="text")]

    async def post(self, qs, cases):
        descs = [c.desc if c is not None else self.t.drv.nop(qs, irq=1) for c in cases]
        entries = await self.t.drv.post(qs, descs)
        for c, e in zip(cases, entries):
            if c is not None:
                c.entry = e
        return entries

    # Observation helpers ----------------------------------------------------------------------
    def src_reads(self, case):
        return self.t.mem.reads_in(case.src, case.src + max(len(case.data), 1))

    @staticmethod
    def outstanding(bursts, t):
        return [b for b in bursts if b.t_addr <= t and (b.t_data is None or b.t_data > t)]

    # The round ----------------------------------------------------------------------------------
    async def run(self):
        rd = await self.start()
        await self.finish(rd)
        self.check_construction(rd)
        await self.restart(rd)
        return len(rd.aborted)

    async def post_round(self):
        """Posts the round's jobs on A, B and C; returns the round's state."""
        qa, qb, qc = self.qa, self.qb, self.qc
        rd = SimpleNamespace(t_start=now_ps(), a_cases=self.a_jobs(),
                             b_cases=self.other_jobs(qb, f"B{self.k}", 200 + 10 * self.k),
                             c_cases=self.other_jobs(qc, f"C{self.k}", 300 + 10 * self.k))
        self.place_errors(rd)
        rd.a_entries = await self.post(qa, rd.a_cases)
        self.t.sb.allow_abort(rd.a_entries)
        await self.post(qb, rd.b_cases)
        self.expect_errors(rd)
        await self.post(qc, rd.c_cases)
        return rd

    def place_errors(self, rd):
        """Error ranges a subclass places in the host memory before the jobs are posted."""

    def expect_errors(self, rd):
        """The error records a subclass expects, once A's and B's jobs are posted."""

    async def write_abort(self, rd):
        """Writes ABORT and records the bursts of A outstanding at its response."""
        rd.t_abort = await write_qctrl(self.t.reg, self.qa, abort=True)
        rd.at_abort = self.outstanding(self.src_reads(self.split), rd.t_abort)
        a_bursts = [b for c in rd.a_cases if c is not None for b in self.src_reads(c)]
        rd.out_at_abort = self.outstanding(a_bursts, rd.t_abort)

    async def start(self):
        rd = await self.post_round()
        d = self.t.drv
        split = self.split
        # Abort once at least two bursts of the split job's source are outstanding (round 0) or
        # once a quarter of its source has been read (round 1).
        need = 2 if self.k == 0 else SPLIT_BYTES // 4

        def ready():
            bs = self.src_reads(split)
            out = self.outstanding(bs, now_ps())
            if self.k == 0:
                return len(out) >= need
            done = sum(b.length * b.size for b in bs if b.t_data is not None)
            return done >= need and len(out) >= 1

        await d.wait_until(ready, 100_000, "outstanding source reads of A's split job",
                           poll_cycles=4)
        await self.write_abort(rd)
        self.log.info("round %d: ABORT written at %d ps with %d source bursts of A's split job "
                      "and %d of A in all outstanding", self.k, rd.t_abort, len(rd.at_abort),
                      len(rd.out_at_abort))
        return rd

    async def finish(self, rd):
        """The round's checks after the ABORT write, up to the construction checks."""
        t = self.t
        d = t.drv
        r = t.reg
        mem = t.mem
        qa, qb, qc = self.qa, self.qb, self.qc
        t_start, t_abort = rd.t_start, rd.t_abort
        a_cases, b_cases, c_cases, a_entries = rd.a_cases, rd.b_cases, rd.c_cases, rd.a_entries
        at_abort, out_at_abort = rd.at_abort, rd.out_at_abort
        # Other queues go on at once and reuse the IDs; A gets descriptors it must not fetch.
        b2 = self.other_jobs(qb, f"B{self.k}'", 400 + 10 * self.k)
        c2 = self.other_jobs(qc, f"C{self.k}'", 500 + 10 * self.k)
        await self.post(qb, b2)
        await self.post(qc, c2)
        late_a = [self.compress(qa, 600 + self.k, 3000, Fmt.ZLIB, f"A{self.k} after abort"),
                  None]
        t_late = now_ps()
        late_entries = await self.post(qa, late_a)
        # ABORT and ENABLE fall once no job of A is left in the cache.
        t_end = now_ps() + 150_000 * self.period
        while True:
            v = await r.read_ok(regs.qreg(qa.q, regs.QCTRL))
            if not v & QCTRL_ABORT:
                break
            assert now_ps() < t_end, (f"QCTRL {v:#x}: ABORT still 1 after 150,000 cycles; "
                                      f"{d.pending_summary()}")
            d.fail_check()
            await t.clocks.core_wait(50)
        t_clear = now_ps()
        assert not v & regs.QCTRL_ENABLE, f"QCTRL {v:#x}: ENABLE still 1 after the abort"
        st = await r.read_ok(regs.qreg(qa.q, regs.QSTATUS))
        assert not st & regs.QSTATUS_BUSY, f"QSTATUS {st:#x}: BUSY after the abort completed"
        fetched = fetched_slots(mem, qa, t_start)
        fetched_entries = [e for e in a_entries + late_entries if e.slot in fetched]
        late_read = [e for e in late_entries if e.slot in fetched_slots(mem, qa, t_late)]
        assert not late_read, (f"descriptor(s) at slot {[e.slot for e in late_read]} posted "
                               f"after the ABORT write were fetched")
        # Records are written before the entries are freed; allow the MSIs to arrive.
        await d.wait_until(lambda: all(e.record is not None and e not in qa.msi_due
                                       for e in fetched_entries), 5_000,
                           "the records and MSIs of A's fetched jobs")
        unfetched_done = [e for e in a_entries + late_entries
                          if e.slot not in fetched and e.record is not None]
        assert not unfetched_done, "a record was written for a descriptor that was not fetched"
        # Descriptors left in the ring were never cancelled: they must complete normally.
        for e in a_entries:
            if e.slot not in fetched:
                t.sb.may_abort.discard(id(e))
        last = max(e.seq for e in fetched_entries)
        want = (next(e.slot for e in fetched_entries if e.seq == last) + 1) % qa.size
        head = await d.read_qhead(qa)
        assert head == want, f"QHEAD {head} after the abort, expected {want} (one past the last " \
                             f"fetched descriptor)"
        aborted = [e for e in a_entries if e.record is not None and is_aborted(e.record)]
        self.log.info("round %d: abort complete %d cycles after the write; %d of %d fetched "
                      "jobs of A ABORTED, %d left in the ring; QHEAD %d", self.k,
                      (t_clear - t_abort) // self.period, len(aborted), len(fetched_entries),
                      len(qa.pending), head)
        assert aborted, "no job of A got an ABORTED record"
        # Aborted jobs stop reading and writing.
        limit = t_abort + STOP_CYCLES * self.period
        for c in a_cases:
            if c is None or c.entry.record is None or not is_aborted(c.entry.record):
                continue
            late_rd = [b for b in self.src_reads(c) if b.t_addr > limit]
            late_wr = [b for b in mem.writes_in(c.dst, c.dst + c.cap) if b.t_addr > limit]
            assert not late_rd, (f"{c.name} (ABORTED): source read at {late_rd[0].t_addr} ps, "
                                 f"{STOP_CYCLES} cycles after the ABORT write passed")
            assert not late_wr, (f"{c.name} (ABORTED): destination write at "
                                 f"{late_wr[0].t_addr} ps, {STOP_CYCLES} cycles after the "
                                 f"ABORT write passed")
        # Other queues complete correctly.
        others = [c for c in b_cases + c_cases + b2 + c2 if c is not None]
        await d.wait_jobs([qb, qc], timeout_cycles=200_000)
        self.jobs.check_all(others)
        problems = []
        for c in a_cases:
            if c is not None:
                problems += check_dest(self.jobs, c)
        assert not problems, f"A's destinations: {problems[:3]}"
        # Construction: the aborted job's reads were in flight and their IDs were reused.
        assert at_abort, "test construction: no source read of the split job outstanding"
        other_bursts = [b for c in others for b in self.src_reads(c)]
        reused = [(a, o) for a in out_at_abort for o in other_bursts
                  if o.axid == a.axid and a.t_data is not None and o.t_addr > a.t_data]
        assert reused, ("test construction: no read of B or C reused an AXI ID of a burst of A "
                        "outstanding at the ABORT write")
        self.log.info("round %d: %d reuses of AXI IDs held at the abort (first ID %d)", self.k,
                      len(reused), reused[0][0].axid)
        rd.late_a, rd.aborted = late_a, aborted

    def check_construction(self, rd):
        """Checks of the stimulus a subclass adds (errors placed); none in the plain round."""

    async def restart(self, rd):
        """Setting ENABLE runs the descriptors left in A's ring and a new job on A."""
        d = self.t.drv
        qa, qb, qc = self.qa, self.qb, self.qc
        # Restart: the descriptors left in the ring and a new job run normally.
        restart_cases = [c for c in rd.a_cases + rd.late_a
                         if c is not None and c.entry.record is None]
        qa.enable = True
        await write_qctrl(self.t.reg, qa)
        new = [self.inflate(qa, 700 + self.k, 6000, Fmt.RAW, f"A{self.k} after restart"), None]
        await self.post(qa, new)
        await d.wait_idle([qa, qb, qc], timeout_cycles=200_000)
        self.jobs.check_all(restart_cases + [c for c in new if c is not None])
        self.log.info("round %d: A restarted; %d jobs left in the ring and %d new completed",
                      self.k, len(restart_cases), 2)


async def run_abort_test(test, rounds):
    d = test.drv
    nq = test.cfg.num_queues
    await d.enable()
    ids = (5, 6, 7) if nq >= 8 else (1, 2, 3)
    qa = await d.setup_queue(ids[0], 4, msi=True)
    qb = await d.setup_queue(ids[1], 4, msi=True)
    qc = await d.setup_queue(ids[2], 4, msi=False)
    total = 0
    for k in range(rounds):
        total += await AbortRound(test, qa, qb, qc, k).run()
    test.log.info("%d ABORTED records in %d rounds; %d records, %d MSI writes", total, rounds,
                  test.sb.records, test.sb.msis)
