"""On-chip event trace with its triggers (register map, TRACE_* and "Event trace"; formats page,
"Event trace entry (64 bits)").

Four captures, each after ARM, with jobs the test posts and checks (dvd_trace_check):

1. No trigger: two one-lane compress jobs (dynamic and fixed), a zlib decompress, an invalid
   descriptor and NOPs on two queues; capture is stopped by clearing ENABLE. Not
   TRIGGERED, not WRAPPED; WPTR entries, every job traced from JOB_CACHED to RECORD with its
   dispatch and lane events, fields and order checked.
2. Job ID (TRACE_TRIG = job_id with TRACE_TRIG_ID = 0x2a as in the requirements), TRACE_POST 5,
   after enough NOPs that the ring wraps: TRIGGERED, STOPPED, WRAPPED; the ring holds
   TRACE_DEPTH entries, the trigger entry (JOB_CACHED of job 0x2a) at TRACE_DEPTH - 1 - 5 from
   the oldest, exactly 5 entries after it (the newest 30 entries are read and checked); WPTR
   unchanged by later jobs.
3. Queue: the first event of the trigger queue is the JOB_CACHED of its first job; every entry
   before it is of the other queue; TRACE_POST 3.
4. Error: an invalid descriptor does not trigger (the queue manager completes it; no JOB_DONE);
   the first JOB_DONE with a status other than OK, of a decompress job whose stream starts with
   BTYPE 3, is the trigger entry, with info = its record's status; TRACE_POST 4.

ARM reads 1 while armed with a trigger kind set and not triggered, and a new ARM clears
TRIGGERED, STOPPED, WRAPPED and WPTR.
"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvd_dbg import AmpDbgAgent  # noqa: E402
from ampenv.dvd_trace_check import check_entries  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

R = regs
TRIG_JOB_ID = 0x2A
WINDOW = 24  # entries read before the trigger entry of the wrapped capture


@pyuvm.test()
class TbDbgTraceTrigger(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 614, "rd_latency": 20, "wr_latency": 10}

    async def nops(self, qs, n, **kw):
        out = []
        while n:
            k = min(n, qs.size - 1)
            out += await self.drv.post(qs, [self.drv.nop(qs, **kw) for _ in range(k)])
            n -= k
        return out

    async def body(self):
        cfg = self.cfg
        d = self.drv
        r = self.reg
        jobs = JobFactory(self)
        dbg = AmpDbgAgent(r, self.clocks, self.mem, cfg)
        depth = cfg.trace_depth
        problems = []

        def fail(msg):
            problems.append(msg)
            self.log.error("%s", msg)

        await d.enable()
        qa = await d.setup_queue(0, 8, msi=True)
        qb = await d.setup_queue(cfg.num_queues - 1, 8, msi=False)

        # 1. No trigger
        await dbg.trace_setup(R.TRACE_TRIG_NONE)
        plain = casegen.text(21, 2000)
        ca = [jobs.compress(qa, casegen.text_binary(22, 3000), Fmt.RAW, Level.FAST,
                            huff=Huff.DYNAMIC, lanes=1, name="dynamic"),
              jobs.decompress(qa, zlib.compress(plain, 6), Fmt.ZLIB, plain=plain, name="inf")]
        cb = [jobs.compress(qb, casegen.text(23, 2000), Fmt.ZLIB, Level.FAST, lanes=1,
                            name="one-lane"),
              jobs.compress(qb, b"abc", Fmt.RAW, level=3, access=False, name="bad")]
        ents = await self.nops(qa, 1)
        ents += await jobs.post(qa, ca)
        ents += await jobs.post(qb, cb)
        ents += await self.nops(qb, 2)
        await d.wait_idle([qa, qb], timeout_cycles=1_500_000)
        jobs.check_all(ca + cb)
        await dbg.trace_stop()
        st, entries, _ = await dbg.trace_entries()
        self.log.info("capture 1: %d entries, status %s", len(entries), st)
        if st.triggered or st.wrapped or st.stopped:
            fail(f"capture 1 (no trigger): status {st}")
        for p in check_entries(entries, ents, cfg, expect_complete=True):
            fail(f"capture 1: {p}")

        # 2. Job ID 0x2a after a wrap
        post = 5
        await dbg.trace_setup(R.TRACE_TRIG_JOB_ID, job_id=TRIG_JOB_ID, post=post)
        await r.expect(R.TRACE_CTRL, R.TRACE_CTRL_ENABLE | R.TRACE_CTRL_ARM, what="TRACE_CTRL "
                       "armed, not triggered")
        await r.expect(R.TRACE_TRIG, R.TRACE_TRIG_JOB_ID, what="TRACE_TRIG")
        await r.expect(R.TRACE_TRIG_ID, TRIG_JOB_ID, what="TRACE_TRIG_ID")
        # A NOP makes at least three events (cached, done, record): depth / 2 NOPs wrap.
        ents = await self.nops(qa, depth // 2 + 8)
        await d.wait_idle([qa], timeout_cycles=1_000_000)
        st = await dbg.trace_status()
        if st.triggered or not st.wrapped:
            fail(f"capture 2 before the trigger job: status {st}, expected wrapped")
        trig = d.nop(qa)
        trig = trig.copy(job_id=TRIG_JOB_ID)
        ents += await d.post(qa, [trig])
        ents += await self.nops(qa, 4)
        await d.wait_idle([qa], timeout_cycles=200_000)
        # The newest entries only (each costs three register accesses): the trigger entry and
        # WINDOW entries before it.
        st, entries, count = await dbg.trace_entries(last=WINDOW + 1 + post)
        self.log.info("capture 2: %d entries, status %s", count, st)
        if not (st.triggered and st.stopped and st.wrapped):
            fail(f"capture 2: status {st}, expected triggered, stopped, wrapped")
        if count != depth:
            fail(f"capture 2: {count} entries, expected {depth}")
        t = entries[-1 - post] if len(entries) > post else None
        if t is None or t.type != R.TEV_JOB_CACHED or t.info != TRIG_JOB_ID or t.qid != qa.q:
            fail(f"capture 2: entry {depth - 1 - post} from the oldest is {t}, expected "
                 f"JOB_CACHED of job {TRIG_JOB_ID:#x}")
        for p in check_entries(entries, ents, cfg):
            fail(f"capture 2: {p}")
        wptr = st.wptr
        ents2 = await self.nops(qa, 3)
        await d.wait_idle([qa], timeout_cycles=100_000)
        st2 = await dbg.trace_status()
        if st2.wptr != wptr:
            fail(f"capture 2: WPTR moved from {wptr} to {st2.wptr} after STOPPED")
        del ents2

        # 3. Queue trigger: the first event of queue qb
        post = 3
        await dbg.trace_setup(R.TRACE_TRIG_QUEUE, queue=qb.q, post=post)
        st = await dbg.trace_status()
        if st.triggered or st.stopped or st.wrapped or st.wptr:
            fail(f"after ARM: status {st}, expected all clear")
        ents = await self.nops(qa, 5)
        await d.wait_idle([qa], timeout_cycles=100_000)
        st = await dbg.trace_status()
        if st.triggered:
            fail("capture 3 triggered by jobs of another queue")
        ents += await self.nops(qb, 3)
        await d.wait_idle([qb], timeout_cycles=100_000)
        st, entries, _ = await dbg.trace_entries()
        if not (st.triggered and st.stopped) or st.wrapped:
            fail(f"capture 3: status {st}, {len(entries)} entries")
        first_b = next((i for i, t in enumerate(entries) if t.qid == qb.q), None)
        if first_b is None:
            fail("capture 3: no entry of the trigger queue")
        else:
            t = entries[first_b]
            if t.type != R.TEV_JOB_CACHED:
                fail(f"capture 3: first entry of queue {qb.q} is {t}, expected JOB_CACHED")
            if len(entries) - first_b - 1 != post:
                fail(f"capture 3: {len(entries) - first_b - 1} entries after the trigger, "
                     f"expected {post}")
            if first_b < 10:
                fail(f"capture 3: only {first_b} entries of queue {qa.q} before the trigger")
        for p in check_entries(entries, ents, cfg):
            fail(f"capture 3: {p}")

        # 4. Error trigger
        post = 4
        await dbg.trace_setup(R.TRACE_TRIG_ERROR, post=post)
        await r.expect(R.TRACE_CTRL, R.TRACE_CTRL_ENABLE | R.TRACE_CTRL_ARM, what="TRACE_CTRL "
                       "armed for the error trigger")
        # An invalid descriptor has no JOB_DONE (the queue manager completes it without a
        # unit): it must not trigger. A raw stream whose first block has BTYPE 3 ends on the
        # inflate lane with DATA_ERR.
        inv = jobs.compress(qb, b"abc", Fmt.RAW, huff=3, access=False, name="bad-huff")
        bad = jobs.decompress(qb, b"\x07" + bytes(15), Fmt.RAW, cap=64, name="bad-btype")
        ents = await self.nops(qb, 2)
        ents += await jobs.post(qb, [inv])
        ents += await self.nops(qb, 1)
        await d.wait_idle([qb], timeout_cycles=100_000)
        st = await dbg.trace_status()
        if st.triggered:
            fail("capture 4: triggered by an invalid descriptor (it has no JOB_DONE)")
        ents += await jobs.post(qb, [bad])
        ents += await self.nops(qb, 4)
        await d.wait_idle([qb], timeout_cycles=100_000)
        st, entries, _ = await dbg.trace_entries()
        await r.expect(R.TRACE_CTRL, R.TRACE_CTRL_ENABLE, what="TRACE_CTRL after the trigger")
        trig_i = next((i for i, t in enumerate(entries) if t.type == R.TEV_JOB_DONE
                       and t.info & 0xFF != Status.OK), None)
        if not (st.triggered and st.stopped):
            fail(f"capture 4: status {st}")
        if trig_i is None:
            fail("capture 4: no JOB_DONE with an error status")
        else:
            t = entries[trig_i]
            want = int(bad.entry.record.status)
            if t.info & 0xFF != want or want == Status.OK:
                fail(f"capture 4: trigger entry {t}, expected the JOB_DONE of the bad stream "
                     f"(record status {want})")
            if len(entries) - trig_i - 1 != post:
                fail(f"capture 4: {len(entries) - trig_i - 1} entries after the trigger, "
                     f"expected {post}")
        for p in check_entries(entries, ents, cfg):
            fail(f"capture 4: {p}")
        await dbg.trace_stop()
        print(f"[{cfg.name}] event trace: 4 captures, {len(problems)} problems", flush=True)
        assert not problems, f"{len(problems)} problems; first: {problems[0]}"
