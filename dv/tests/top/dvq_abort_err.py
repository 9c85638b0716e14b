"""The abort-with-error round of tb_queue_abort_err (register map, "Abort"; requirements, corner
cases: a queue abort or AXI error while the aborted job's reads are still returning and its IDs
are being reused).

``AbortErrRound`` is the round of ``queue_abort.AbortRound`` (its docstring lists the checks,
which all apply unchanged) with the error placed from the observed read traffic instead of at
fixed source offsets:

- Queue A's split job's source reads are watched in the host memory's burst log. Once at least
  two of its bursts are outstanding, the outstanding burst whose data is due last (its AR seen,
  no beat returned, data due at least ``ERR_LEAD`` cycles later) gets a DECERR range over its
  bytes in the error map, which the host memory consults as it returns each beat, and ABORT is
  written at once. So the abort lands while that read is outstanding and its beats return
  DECERR while the aborted job's reads drain.
- One inflate job of queue B meets SLVERR in the middle of its source (as in ``AbortRound``);
  the queue goes on.

Checks added to the round's own: the DECERR burst's AR came before the ABORT write's response
and its last beat after it, it returned DECERR on at least one beat, and the split job's record
is the AXI error record (AXI_RD_ERR / AXI_DECERR) or ABORTED; B's SLVERR range was read and its
record is AXI_RD_ERR / AXI_SLVERR. The times of both error beats against the abort are printed.
"""

from ampenv import regs
from ampenv.dvq_queues import QCTRL_ABORT, check_dest, fetched_slots, now_ps, write_qctrl
from ampmodel.codes import Err, Fmt, Status
from ampmodel.completion import is_aborted
from queue_abort import STOP_CYCLES, AbortRound

ERR_LEAD = 100  # cycles: the chosen burst's data is due at least this long after the choice


class AbortErrRound(AbortRound):
    def __init__(self, test, qa, qb, qc, k: int):
        super().__init__(test, qa, qb, qc, k, err=True)

    def err_target(self, now):
        """The outstanding split-job burst whose data is due last, if due ERR_LEAD cycles on."""
        out = [b for b in self.outstanding(self.src_reads(self.split), now)
               if b.t_data is None and b.due >= now + ERR_LEAD * self.period]
        return max(out, key=lambda b: b.due) if out else None

    async def run(self):
        t = self.t
        d = t.drv
        r = t.reg
        mem = t.mem
        qa, qb, qc = self.qa, self.qb, self.qc
        t_start = now_ps()
        a_cases = self.a_jobs()
        b_cases = self.other_jobs(qb, f"B{self.k}", 200 + 10 * self.k)
        c_cases = self.other_jobs(qc, f"C{self.k}", 300 + 10 * self.k)
        bad_b = b_cases[1]
        b_err = mem.err_map.add(bad_b.src + len(bad_b.data) // 2, 64, regs.SLVERR, read=True,
                                write=False)
        a_entries = await self.post(qa, a_cases)
        t.sb.allow_abort(a_entries)
        await self.post(qb, b_cases)
        self.jobs.expect_axi_error(bad_b, Status.AXI_RD_ERR, Err.AXI_SLVERR)
        await self.post(qc, c_cases)
        split = self.split

        def ready():
            now = now_ps()
            return (len(self.outstanding(self.src_reads(split), now)) >= 2
                    and self.err_target(now) is not None)

        await d.wait_until(ready, 100_000, "two outstanding source reads of A's split job, one "
                           f"due {ERR_LEAD} cycles on", poll_cycles=2)
        target = self.err_target(now_ps())
        lo = max(target.start, split.src)
        hi = min(target.end, split.src + len(split.data))
        a_err = mem.err_map.add(lo, hi - lo, regs.DECERR, read=True, write=False)
        self.jobs.expect_axi_error(split, Status.AXI_RD_ERR, Err.AXI_DECERR)
        t_abort = await write_qctrl(r, qa, abort=True)
        at_abort = self.outstanding(self.src_reads(split), t_abort)
        a_bursts = [b for c in a_cases if c is not None for b in self.src_reads(c)]
        out_at_abort = self.outstanding(a_bursts, t_abort)
        self.log.info("round %d: DECERR placed on the split job's burst at %#x (id %d, AR %d "
                      "cycles before the ABORT write's response); ABORT written at %d ps with %d "
                      "source bursts of A's split job and %d of A in all outstanding", self.k,
                      target.start, target.axid, (t_abort - target.t_addr) // self.period,
                      t_abort, len(at_abort), len(out_at_abort))
        # Other queues go on at once and reuse the IDs; A gets descriptors it must not fetch.
        b2 = self.other_jobs(qb, f"B{self.k}'", 400 + 10 * self.k)
        c2 = self.other_jobs(qc, f"C{self.k}'", 500 + 10 * self.k)
        await self.post(qb, b2)
        await self.post(qc, c2)
        late_a = [self.compress(qa, 600 + self.k, 3000, Fmt.ZLIB, f"A{self.k} after abort"), None]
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
        # Construction: the DECERR read was outstanding at the abort and returned the error
        # after it, while the aborted job's reads drained.
        assert target.t_addr < t_abort, "test construction: the DECERR burst's AR after ABORT"
        assert target.t_data is not None and target.t_data > t_abort, (
            "test construction: the DECERR burst returned before the ABORT write's response")
        assert a_err.hits > 0 and target.resp == regs.DECERR, (
            f"test construction: the DECERR burst returned no error beat (hits {a_err.hits})")
        rec = split.entry.record
        self.log.info("round %d: DECERR beats returned %d cycles after the ABORT write's "
                      "response; split job record status %#x err %#x", self.k,
                      (target.t_data - t_abort) // self.period, int(rec.status), int(rec.err))
        assert b_err.hits > 0, "test construction: B's SLVERR range was never read"
        b_hit = [b for b in self.src_reads(bad_b) if b.resp == regs.SLVERR]
        self.log.info("round %d: B's SLVERR burst returned %d cycles after the ABORT write's "
                      "response", self.k, (b_hit[0].t_data - t_abort) // self.period)
        for e in (a_err, b_err):
            mem.err_map.remove(e)
        # Restart: the descriptors left in the ring and a new job run normally.
        restart_cases = [c for c in a_cases + late_a if c is not None and c.entry.record is None]
        qa.enable = True
        await write_qctrl(r, qa)
        new = [self.inflate(qa, 700 + self.k, 6000, Fmt.RAW, f"A{self.k} after restart"), None]
        await self.post(qa, new)
        await d.wait_idle([qa, qb, qc], timeout_cycles=200_000)
        self.jobs.check_all(restart_cases + [c for c in new if c is not None])
        self.log.info("round %d: A restarted; %d jobs left in the ring and %d new completed",
                      self.k, len(restart_cases), 2)
        return len(aborted)


async def run_abort_err_test(test):
    d = test.drv
    nq = test.cfg.num_queues
    await d.enable()
    ids = (5, 6, 7) if nq >= 8 else (1, 2, 3)
    qa = await d.setup_queue(ids[0], 4, msi=True)
    qb = await d.setup_queue(ids[1], 4, msi=True)
    qc = await d.setup_queue(ids[2], 4, msi=False)
    total = await AbortErrRound(test, qa, qb, qc, 0).run()
    test.log.info("%d ABORTED records; %d records, %d MSI writes", total, test.sb.records,
                  test.sb.msis)
