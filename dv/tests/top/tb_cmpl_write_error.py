"""Completion-record and MSI write errors: the queue enters its error state and stops; the other
queues keep completing their jobs.

Per the register map's queue behaviour (the write-error rule with several records of a queue in
flight), the queue manager page ("Errors") and the IRQ registers: a record write answered
SLVERR or DECERR sets QSTATUS.ERROR with CAUSE RECORD_WR, an MSI write answered SLVERR or
DECERR sets it with CAUSE MSI_WR; QERR_LO/HI show the queue and IRQ_STATUS.QUEUE_ERROR is set;
irq_o = IRQ_STATUS & IRQ_ENABLE (low while disabled, high once enabled, low after the W1C);
QHEAD stays at the failing job (also when its record was written and only its MSI failed); the
jobs before it keep their records and MSIs; every later job is dropped: it gets no MSI, and a
record only if it was issued while the failing write was in flight (such a record may land and
is then checked against the model, but QHEAD does not pass it); a later job that is still
running in its unit at the error can get no record at all (its record area stays as the driver
cleared it, and the record monitor reports any byte written there); the MSI is not retried; the
queue reads nothing more from its ring while in error, even when QTAIL moves; writing 0 to
QSTATUS or IRQ_STATUS changes nothing. A later job that was already dispatched finishes in its
unit (its destination holds the model's stream), and while it runs the queue is busy
(QSTATUS.BUSY) and a RING_SIZE write is SLVERR. Recovery as specified: rewrite RING_SIZE (QHEAD
and QTAIL to 0, ERROR kept), then W1C of ERROR; the queue then completes new jobs (recovery by
the W1C alone, without the RING_SIZE rewrite, is checked by tb_cmpl_error_resume). Every record
written, of the failing queue and of the others (NOP jobs and a compress job posted during an
error window), is checked against the model by the scoreboard.

The failing job's record (record errors) is never stored, so it is taken off the scoreboard's
pending list before the doorbell: the records of later jobs that the rule lets land are then
checked in ring order after the job before it.
"""

import os
import random
import sys

import cocotb
import pyuvm
from cocotb.utils import get_sim_time

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

ERR_FIELDS = regs.QSTATUS_ERROR | regs.QSTATUS_CAUSE_MASK


@pyuvm.test()
class TbCmplWriteError(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 500_000, "seed": 1212, "rd_latency": 30, "wr_latency": 20,
                "wr_jitter": 10}

    # Helpers ----------------------------------------------------------------------------------
    def now(self) -> int:
        return int(get_sim_time("ps"))

    async def background(self, queues, rng, stop):
        """NOP jobs on the other queues until stop is set."""
        d = self.drv
        while not stop[0]:
            for qs in queues:
                if d.outstanding(qs) + 2 <= qs.size - 1:
                    await d.post(qs, [d.nop(qs, irq=rng.random() < 0.7)
                                      for _ in range(rng.randint(1, 2))])
            await self.clocks.core_wait(rng.randrange(20, 120))

    async def queue_idle(self, qs, timeout_cycles=20_000):
        """All posted jobs of the queue done: QHEAD == QTAIL, QSTATUS EMPTY, not BUSY, no ERROR.

        STATUS.IDLE is not checked: the other queues are busy meanwhile.
        """
        d = self.drv
        await d.wait_jobs([qs], timeout_cycles)
        for _ in range(20):
            h = await d.read_qhead(qs)
            if h == qs.tail:
                break
        assert h == qs.tail, f"queue {qs.q}: QHEAD {h} after all records, expected {qs.tail}"
        await self.reg.expect(regs.qreg(qs.q, regs.QSTATUS), regs.QSTATUS_EMPTY,
                              what=f"queue {qs.q} QSTATUS when its jobs are done")

    def other_records(self):
        return sum(len(qs.done) for qs in self.others)

    async def qerr(self) -> int:
        lo = await self.reg.read_ok(regs.QERR_LO)
        hi = await self.reg.read_ok(regs.QERR_HI)
        return hi << 32 | lo

    async def wait_error(self, q, cause, timeout_cycles=20_000):
        t_end = self.now() + timeout_cycles * self.clocks.core_period_ps
        while True:
            st = await self.reg.read_ok(regs.qreg(q, regs.QSTATUS))
            if st & regs.QSTATUS_ERROR:
                break
            self.env.fail_on_errors()
            assert self.now() < t_end, f"queue {q}: QSTATUS.ERROR never set"
        t_seen = self.now()
        got = (st & regs.QSTATUS_CAUSE_MASK) >> regs.QSTATUS_CAUSE_SHIFT
        assert got == cause, f"queue {q}: QSTATUS {st:#x} CAUSE {got}, expected {cause}"
        assert not st & regs.QSTATUS_EMPTY, f"queue {q}: QSTATUS {st:#x} EMPTY with jobs left"
        qerr = await self.qerr()
        assert qerr == 1 << q, f"QERR {qerr:#x}: expected only queue {q} ({1 << q:#x})"
        return st, t_seen

    async def wait_irq(self, level, cycles=64):
        for _ in range(cycles):
            if int(self.env.dut.irq_o.value) == level:
                return
            await self.clocks.core_wait(1)
        raise AssertionError(f"irq_o did not go to {level} within {cycles} core cycles")

    async def check_irq_after_error(self, irq_enabled):
        r = self.reg
        await r.expect(regs.IRQ_STATUS, regs.IRQ_QUEUE_ERROR, what="IRQ_STATUS after the error")
        if irq_enabled:
            await self.wait_irq(1)
        else:
            await self.clocks.core_wait(40)
            assert int(self.env.dut.irq_o.value) == 0, "irq_o high while IRQ_ENABLE is 0"
            await r.write_ok(regs.IRQ_ENABLE, regs.IRQ_QUEUE_ERROR)
            await self.wait_irq(1)
        # Writing 0 leaves a W1C bit unchanged.
        await r.write_ok(regs.IRQ_STATUS, 0)
        await r.expect(regs.IRQ_STATUS, regs.IRQ_QUEUE_ERROR, what="IRQ_STATUS after writing 0")
        await r.write_ok(regs.IRQ_STATUS, regs.IRQ_QUEUE_ERROR)
        await r.expect(regs.IRQ_STATUS, 0, what="IRQ_STATUS after W1C")
        await self.wait_irq(0)

    async def check_stopped(self, qs, register: bool):
        """QTAIL moves on; the queue must not read its ring while in error.

        ``register``: the new descriptors are expected to complete after the recovery (the queue
        resumes at its fetch pointer); otherwise they are only written to the ring (the ring is
        restarted before recovery).
        """
        d = self.drv
        t0 = self.now()
        if register:
            entries = await d.post(qs, [d.nop(qs, irq=1) for _ in range(2)])
        else:
            entries = []
            for _ in range(2):
                self.mem.write(qs.slot_addr(qs.tail), d.nop(qs, irq=1).pack())
                qs.tail = (qs.tail + 1) % qs.size
            await d.doorbell(qs)
        await self.clocks.core_wait(800)
        lo = qs.ring_base
        assert not self.mem.reads_in(lo, lo + 64 * qs.size, since_ps=t0), (
            f"queue {qs.q} read its ring while in the error state")
        assert all(e.record is None for e in entries), "record written while in the error state"
        return entries

    def drop_fetched(self, qs, entries, since_ps):
        """Stop expecting the jobs whose descriptors were read before the error (dropped)."""
        dropped = []
        for e in entries:
            a = qs.slot_addr(e.slot)
            if e in qs.pending and self.mem.reads_in(a, a + 64, since_ps=since_ps):
                self.rec_mon_unwatch(e)
                qs.pending.remove(e)
                dropped.append(e)
        return dropped

    def rec_mon_unwatch(self, e):
        self.env.rec_mon.unwatch(e)

    def dropped_records(self, qs, entries, what):
        """Later jobs of a failed write: a record, if one landed, is the model's (the scoreboard
        checked it) and brings no MSI (the rule: a dropped job gets no MSI unless its MSI was
        issued before the error; the tests use no MSI on them). Returns the jobs with a record.
        """
        landed = [e for e in entries if e.record is not None]
        for e in landed:
            assert e not in qs.msi_due and e.t_msi_ps is None, (
                f"{what}: MSI of dropped slot {e.slot}")
        self.log.info("%s: %d of %d later jobs had their record issued before the error "
                      "(slots %s)", what, len(landed), len(entries), [e.slot for e in landed])
        return landed

    def check_record_areas_clear(self, entries, what):
        for e in entries:
            got = self.mem.read(e.cmpl_addr, 64)
            assert got == bytes(64), (f"{what}: record area of slot {e.slot} (job_id "
                                      f"{e.desc.job_id:#x}) was written")

    async def restart_and_clear(self, qs, cause):
        """RING_SIZE rewrite (QHEAD, QTAIL to 0; ERROR kept), then W1C of ERROR."""
        r = self.reg
        q = qs.q
        await self.drv.restart_ring(qs)
        await r.expect(regs.qreg(q, regs.QHEAD), 0, what="QHEAD after the RING_SIZE rewrite")
        await r.expect(regs.qreg(q, regs.QTAIL), 0, what="QTAIL after the RING_SIZE rewrite")
        want = regs.QSTATUS_ERROR | cause << regs.QSTATUS_CAUSE_SHIFT | regs.QSTATUS_EMPTY
        await r.expect(regs.qreg(q, regs.QSTATUS), want,
                       what="QSTATUS after the RING_SIZE rewrite (ERROR kept)")
        await self.clear_error(qs)
        await r.expect(regs.qreg(q, regs.QSTATUS), regs.QSTATUS_EMPTY,
                       what="QSTATUS after the W1C of ERROR")

    async def clear_error(self, qs):
        r = self.reg
        q = qs.q
        st = await r.read_ok(regs.qreg(q, regs.QSTATUS))
        await r.write_ok(regs.qreg(q, regs.QSTATUS), 0)
        await r.expect(regs.qreg(q, regs.QSTATUS), st, mask=ERR_FIELDS,
                       what="QSTATUS after writing 0")
        await r.write_ok(regs.qreg(q, regs.QSTATUS), regs.QSTATUS_ERROR)
        await r.expect(regs.qreg(q, regs.QSTATUS), 0, mask=ERR_FIELDS,
                       what="QSTATUS ERROR and CAUSE after the W1C")
        assert await self.qerr() == 0, "QERR not 0 after the W1C"
        assert int(self.env.dut.irq_o.value) == 0, "irq_o high after both W1Cs"

    # Record write error ------------------------------------------------------------------------
    async def record_phase(self, qs, resp, irq_enabled, long_job):
        """Jobs good, bad[, compress], nop in one doorbell; bad's record write fails."""
        d = self.drv
        r = self.reg
        q = qs.q
        good = d.nop(qs, irq=1)
        bad = d.nop(qs, irq=1)
        descs = [good, bad]
        case = None
        if long_job:
            n = 16384 if self.cfg.name == "server" else 12288
            case = self.jobs.compress(qs, casegen.KINDS["mixed"](71, n), Fmt.ZLIB, Level.FAST,
                                      name="dispatched behind the failing record")
            descs.append(case.desc)
        descs.append(d.nop(qs, irq=0))
        err = self.mem.err_map.add(bad.cmpl_addr, 64, resp, read=False, write=True)
        others_before = self.other_records()
        entries = await d.post(qs, descs, doorbell=False)
        # The failing record is never stored: take it off the pending list before the doorbell.
        self.rec_mon_unwatch(entries[1])
        qs.pending.remove(entries[1])
        await d.doorbell(qs)
        st, _ = await self.wait_error(q, regs.QERR_RECORD_WR)
        assert err.hits > 0, "the failing record was never written"
        if long_job:
            # The compress job was dispatched before the error: it runs on in its lane, the queue
            # is busy and the ring cannot be restarted.
            assert st & regs.QSTATUS_BUSY, f"QSTATUS {st:#x}: not BUSY with a job in its unit"
            await r.expect_resp_write(regs.qreg(q, regs.RING_SIZE), qs.log2size, regs.SLVERR,
                                      what="RING_SIZE write while a dispatched job runs")
            # A compress job on another queue meanwhile.
            o = self.others[0]
            oc = self.jobs.compress(o, casegen.KINDS["text"](72, 3000), Fmt.GZIP, Level.DEFAULT,
                                    name="other queue during the error")
            await self.jobs.post(o, [oc])
            self.other_cases.append(oc)
            t_end = self.now() + 60_000 * self.clocks.core_period_ps
            while (await r.read_ok(regs.qreg(q, regs.QSTATUS))) & regs.QSTATUS_BUSY:
                assert self.now() < t_end, "the dispatched job never left the cache"
                await self.clocks.core_wait(200)
            exp = entries[2].expected
            assert self.mem.read(case.dst, len(exp.output)) == exp.output, (
                "the job dispatched before the error did not write the model's stream")
        await self.check_irq_after_error(irq_enabled)
        await self.clocks.core_wait(600)
        assert entries[0].record is not None, "the record before the failing one was not written"
        assert entries[1].record is None, "the failing record was captured"
        landed = self.dropped_records(qs, entries[2:], "record error")
        if long_job:
            # The compress job was still in its lane at the error, and the NOP after it waits
            # for its record: neither can have had its record issued by then.
            assert not landed, (f"records written for dropped slots {[e.slot for e in landed]} "
                                f"that were not issued before the error")
        self.check_record_areas_clear([e for e in entries[1:] if e.record is None],
                                      "record error")
        h = await d.read_qhead(qs)
        assert h == entries[1].slot, (f"queue {q}: QHEAD {h}, expected the failing slot "
                                      f"{entries[1].slot}")
        await r.expect(regs.qreg(q, regs.QSTATUS), st & ERR_FIELDS,
                       mask=ERR_FIELDS | regs.QSTATUS_BUSY, what="QSTATUS after the flush")
        await self.check_stopped(qs, register=False)
        d.abandon(qs)
        self.mem.err_map.remove(err)
        await self.restart_and_clear(qs, regs.QERR_RECORD_WR)
        after = await d.post(qs, [d.nop(qs, irq=1) for _ in range(3)])
        await self.queue_idle(qs)
        assert all(e.record is not None for e in after)
        assert self.other_records() > others_before, "other queues completed nothing meanwhile"

    # MSI write error ---------------------------------------------------------------------------
    async def msi_phase(self, qs, resp, restart):
        """A good job with MSI first; then jobs a (no MSI), b (MSI fails), c, d (no MSI) in one
        doorbell: a and b get their records, QHEAD stays at b, c and d are dropped (their
        records may land if issued while b's writes were in flight; b's MSI is the only MSI
        write of the doorbell, so a retry would show as a second one)."""
        d = self.drv
        r = self.reg
        q = qs.q
        await d.post(qs, [d.nop(qs, irq=1)])
        await d.wait_jobs([qs], timeout_cycles=10_000)
        err = self.mem.err_map.add(qs.msi_addr, 4, resp, read=False, write=True)
        others_before = self.other_records()
        t_post = self.now()
        entries = await d.post(qs, [d.nop(qs, irq=0), d.nop(qs, irq=1), d.nop(qs, irq=0),
                                    d.nop(qs, irq=0)])
        await self.wait_error(q, regs.QERR_MSI_WR)
        await self.check_irq_after_error(True)
        await self.clocks.core_wait(600)
        a, b = entries[0], entries[1]
        assert a.record is not None and b.record is not None, (
            "the records before the failing MSI were not written")
        landed = self.dropped_records(qs, entries[2:], "MSI error")
        self.check_record_areas_clear([e for e in entries[2:] if e.record is None], "MSI error")
        msi_writes = self.mem.writes_in(qs.msi_addr, qs.msi_addr + 4, since_ps=t_post)
        assert len(msi_writes) == 1 and err.hits > 0, (
            f"{len(msi_writes)} MSI write bursts after the post, expected one (not retried)")
        assert b in qs.msi_due, "test construction: the scoreboard does not expect b's MSI"
        qs.msi_due.remove(b)
        h = await d.read_qhead(qs)
        assert h == b.slot, f"queue {q}: QHEAD {h}, expected slot {b.slot} of the failing MSI"
        extra = await self.check_stopped(qs, register=not restart)
        self.mem.err_map.remove(err)
        if restart:
            d.abandon(qs)
            await self.restart_and_clear(qs, regs.QERR_MSI_WR)
        else:
            dropped = self.drop_fetched(qs, entries[2:], t_post) + landed
            assert dropped, "test construction: no job of the doorbell was in the cache"
            left = [e for e in entries[2:] + extra if e not in dropped]
            assert all(e in qs.pending for e in left)
            self.log.info("queue %d: %d jobs dropped, %d to complete after the W1C", q,
                          len(dropped), len(left))
            await self.clear_error(qs)
        after = await d.post(qs, [d.nop(qs, irq=1) for _ in range(2)])
        await self.queue_idle(qs)
        assert all(e.record is not None for e in after)
        if not restart:
            assert all(e.record is not None for e in extra), (
                "descriptors posted while in error did not complete after the W1C")
        assert self.other_records() > others_before, "other queues completed nothing meanwhile"

    async def start(self):
        """Queues A (record errors) and B (MSI errors), the others with background NOPs."""
        d = self.drv
        rng = random.Random(self.tbcfg.seed)
        nq = self.cfg.num_queues
        self.jobs = JobFactory(self)
        self.other_cases = []
        if nq >= 64:
            qa, qb, oq = 5, 40, (0, 33, nq - 1)
        else:
            qa, qb, oq = 1, 2, (0, nq - 1)
        await d.enable()
        A = await d.setup_queue(qa, 3, msi=True)
        B = await d.setup_queue(qb, 3, msi=True)
        self.others = [await d.setup_queue(q, 3, msi=True) for q in oq]
        for qs in [A, B] + self.others:
            await d.post(qs, [d.nop(qs, irq=1) for _ in range(2)])
        await d.wait_idle(timeout_cycles=10_000)
        self.stop = [False]
        self.bg = cocotb.start_soon(self.background(self.others, rng, self.stop))
        return A, B

    async def finish(self, min_other_jobs):
        self.stop[0] = True
        await self.bg
        await self.drv.wait_idle(timeout_cycles=30_000)
        self.jobs.check_all(self.other_cases)
        for qs in self.others:
            assert len(qs.done) >= min_other_jobs, (f"queue {qs.q} completed only "
                                                    f"{len(qs.done)} jobs")
        self.log.info("%d records, %d MSI writes", self.sb.records, self.sb.msis)

    async def body(self):
        A, B = await self.start()
        await self.record_phase(A, regs.SLVERR, irq_enabled=False, long_job=False)
        await self.record_phase(A, regs.DECERR, irq_enabled=True, long_job=True)
        await self.msi_phase(B, regs.DECERR, restart=True)
        await self.msi_phase(B, regs.SLVERR, restart=True)
        await self.finish(min_other_jobs=8)
