"""Queue drain (register map: QCTRL.DRAIN, QSTATUS.DRAINED, "Drain").

Queue A gets more small compress jobs and NOPs than the 16-entry descriptor cache holds, on one
doorbell; queue B runs jobs throughout. Once A has jobs in the cache and descriptors not yet
fetched, DRAIN is written (ENABLE and MSI_ENABLE kept). Checked:

- QCTRL reads DRAIN back as written;
- no read of A's ring has its AR handshake more than ``SLACK_CYCLES`` after the DRAIN write's
  response (a fetch issued before the write may wait in the read DMA for an AXI ID), and none
  once DRAINED has read 1;
- doorbells are accepted while draining: more descriptors are posted with a QTAIL write, QTAIL
  reads back as written and nothing is fetched for them;
- the jobs already in the cache complete normally, in ring order, with their MSIs (every record
  against the model by the scoreboard);
- ``QSTATUS.DRAINED`` is polled throughout: it never reads 1 while a fetched job of A has no
  durable record (its entry stays in the cache until the record's B response at least; the MSI
  may still be in the write DMA when the entry is freed, so it is not required), it reads 1
  within a time-out once they all have, stays 1, and BUSY is 0 whenever DRAINED is 1; ``QHEAD`` is then one past the last fetched descriptor;
- queue B's jobs posted during the drain complete;
- writing DRAIN = 0 resumes fetching at the fetch pointer: every posted job of A completes;
- DRAIN on an idle queue reads DRAINED = 1 and posts nothing.

Construction checks: at the DRAIN write, A had fetched jobs without a record and posted
descriptors not fetched.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvq_queues import (QCTRL_DRAIN, QSTATUS_DRAINED, fetched_slots,  # noqa: E402
                               now_ps, ring_reads, write_qctrl)
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

# A fetch the queue manager issued just before the DRAIN write may wait in the read DMA for an
# AXI ID (all of them can be held by the jobs' source reads): its AR may come this many cycles
# after the write's response.
SLACK_CYCLES = 300


@pyuvm.test()
class TbQueueDrain(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 2101, "rd_latency": 60, "rd_jitter": 20,
                "wr_latency": 30, "wr_jitter": 10}

    def job_list(self, jobs, qs, n, seed):
        cases, descs = [], []
        for i in range(n):
            if i % 4 == 3:
                descs.append(self.drv.nop(qs, irq=i % 2))
                cases.append(None)
            else:
                kind = ("text", "binary", "mixed")[i % 3]
                c = jobs.compress(qs, casegen.KINDS[kind](seed + i, 1200 + 97 * i),
                                  (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3], Level.FAST, lanes=1,
                                  irq=1, name=f"q{qs.q} job {i}")
                descs.append(c.desc)
                cases.append(c)
        return cases, descs

    async def body(self):
        d = self.drv
        r = self.reg
        jobs = JobFactory(self)
        nq = self.cfg.num_queues
        await d.enable()
        qa = await d.setup_queue(4 % nq, 6, msi=True)
        qb = await d.setup_queue(9 % nq if nq > 4 else 3, 5, msi=True)
        t_start = now_ps()
        a_cases, a_descs = self.job_list(jobs, qa, 40, 500)
        a_entries = await d.post(qa, a_descs)
        b_cases, b_descs = self.job_list(jobs, qb, 8, 900)
        b_entries = await d.post(qb, b_descs)
        for c, e in zip(a_cases + b_cases, a_entries + b_entries):
            if c is not None:
                c.entry = e
        # Wait for two records of A, then drain.
        await d.wait_until(lambda: len(qa.done) >= 2, 60_000, "two records of queue A")
        qa.drain = True
        t_drain = await write_qctrl(r, qa)
        v = await r.read_ok(regs.qreg(qa.q, regs.QCTRL))
        assert v & QCTRL_DRAIN, f"QCTRL reads {v:#x} after a write with DRAIN = 1"
        fetched = fetched_slots(self.mem, qa, t_start, t_drain)
        in_cache = [e for e in a_entries if e.slot in fetched and e.record is None]
        unfetched = [e for e in a_entries if e.slot not in fetched]
        self.log.info("DRAIN written: %d of A's jobs fetched (%d without a record), %d not "
                      "fetched", len(fetched), len(in_cache), len(unfetched))
        assert in_cache, "test construction: no job of A in the cache at the DRAIN write"
        assert unfetched, "test construction: every descriptor of A fetched before the DRAIN"
        # A doorbell during the drain: kept, nothing fetched.
        extra_cases, extra_descs = self.job_list(jobs, qa, 5, 700)
        extra_entries = await d.post(qa, extra_descs)
        for c, e in zip(extra_cases, extra_entries):
            if c is not None:
                c.entry = e
        await r.expect(regs.qreg(qa.q, regs.QTAIL), qa.tail, what="QTAIL posted while draining")
        # B keeps running.
        b2_cases, b2_descs = self.job_list(jobs, qb, 6, 1300)
        b2_entries = await d.post(qb, b2_descs)
        for c, e in zip(b2_cases, b2_entries):
            if c is not None:
                c.entry = e
        # Poll DRAINED until it is 1 and check it against the jobs of A fetched before.
        t_end = now_ps() + 100_000 * self.clocks.core_period_ps
        polls = zeros = 0
        while True:
            t_rd = now_ps()
            st = await r.read_ok(regs.qreg(qa.q, regs.QSTATUS))
            polls += 1
            fetched = fetched_slots(self.mem, qa, t_start)
            left = [e for e in a_entries if e.slot in fetched and e.record_durable_ps() is None]
            if st & QSTATUS_DRAINED:
                assert not left, (f"QSTATUS {st:#x}: DRAINED with {len(left)} fetched job(s) of "
                                  f"A not complete (first slot {left[0].slot}) at {t_rd} ps")
                assert not st & regs.QSTATUS_BUSY, f"QSTATUS {st:#x}: DRAINED and BUSY"
                break
            zeros += 1
            assert now_ps() < t_end, f"DRAINED not set; {d.pending_summary()}"
            d.fail_check()
            await self.clocks.core_wait(20)
        t_drained = now_ps()
        late = ring_reads(self.mem, qa, t_drain + SLACK_CYCLES * self.clocks.core_period_ps)
        assert not late, (f"{len(late)} read(s) of A's ring more than {SLACK_CYCLES} cycles "
                          f"after the DRAIN write, first at {late[0].t_addr} ps (DRAIN at "
                          f"{t_drain} ps)")
        fetched = fetched_slots(self.mem, qa, t_start)
        done_a = [e for e in a_entries if e.record is not None]
        assert all(e.slot in fetched for e in done_a)
        last = max(e.seq for e in a_entries if e.slot in fetched)
        want_head = next(e.slot for e in a_entries if e.seq == last) + 1
        head = await d.read_qhead(qa)
        assert head == want_head % qa.size, (f"QHEAD {head} after the drain, expected one past "
                                             f"the last fetched slot: {want_head % qa.size}")
        await self.clocks.core_wait(500)
        st = await r.read_ok(regs.qreg(qa.q, regs.QSTATUS))
        assert st & QSTATUS_DRAINED, f"QSTATUS {st:#x}: DRAINED fell while DRAIN is 1"
        assert not st & regs.QSTATUS_EMPTY, f"QSTATUS {st:#x}: EMPTY with jobs still posted"
        assert not ring_reads(self.mem, qa, t_drained), "A's ring read while drained"
        self.log.info("DRAINED read 0 %d times of %d polls; set %d cycles after the DRAIN "
                      "write; QHEAD %d", zeros, polls,
                      (t_drained - t_drain) // self.clocks.core_period_ps, head)
        await d.wait_jobs([qb], timeout_cycles=60_000)
        # Resume.
        qa.drain = False
        t_resume = await write_qctrl(r, qa)
        await d.wait_idle([qa, qb], timeout_cycles=150_000)
        assert ring_reads(self.mem, qa, t_resume), "no fetch after DRAIN was cleared"
        st = await r.read_ok(regs.qreg(qa.q, regs.QSTATUS))
        assert not st & QSTATUS_DRAINED, f"QSTATUS {st:#x}: DRAINED with DRAIN = 0"
        cases = [c for c in a_cases + b_cases + extra_cases + b2_cases if c is not None]
        jobs.check_all(cases)
        # DRAIN on an idle queue: DRAINED at once, nothing fetched.
        qa.drain = True
        t0 = await write_qctrl(r, qa)
        for _ in range(20):
            st = await r.read_ok(regs.qreg(qa.q, regs.QSTATUS))
            if st & QSTATUS_DRAINED:
                break
        assert st & QSTATUS_DRAINED, f"QSTATUS {st:#x}: idle queue not DRAINED"
        qa.drain = False
        await write_qctrl(r, qa)
        assert not ring_reads(self.mem, qa, t0), "idle queue read its ring around a drain"
        self.log.info("%d records of A, %d of B checked", len(qa.done), len(qb.done))
