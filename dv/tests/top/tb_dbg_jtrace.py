"""Job trace ring (register map, JTRACE_*; formats page, "Job trace record (64 bytes)").

A ring of four records (JTRACE_SIZE = 2) takes the trace of eleven jobs on two queues, so it
wraps twice: NOPs, one-lane compress jobs (fixed and dynamic), a compress job split over two
lanes (lanes 2, prime 1K, 500 bytes past the split rule's threshold for two segments; the
model's split is checked to have two), zlib decompress jobs and an invalid descriptor.
Every job trace record written to host memory is caught as it is written
(ampenv.dvd_dbg.AmpJtraceMonitor) and checked field by field:

- the k-th record written sits at ring index k mod 4, and there is exactly one per completion
  record, in each queue's ring order;
- status, err, qid, job_id, bytes_consumed, bytes_produced, start_cycle, end_cycle and
  desc_index equal the job's completion record (itself checked against the model by the
  scoreboard); tag below the descriptor cache size with bits 7:4 zero; opcode from the
  descriptor;
- clane_mask: as many lanes as the model's segment split has segments, all below NUM_CLANES,
  for compress jobs that ran; 0 for the other opcodes and for the invalid descriptor;
- ilane: below NUM_ILANES for decompress jobs, 0xFF for every other job; reserved bytes zero.

Then JTRACE_HEAD counts the records and JTRACE_DROPS is 0 (no record dropped so far: the
trace writes kept up); with JTRACE_CTRL.ENABLE = 0 a job writes no record and JTRACE_HEAD and
JTRACE_DROPS hold; a JTRACE_SIZE write sets JTRACE_HEAD and JTRACE_DROPS to 0 and the next
record goes to index 0.

Drops (register map, "Job trace records pass through a queue of 4 records"): a completion
record issued while the queue is full gets no job trace record, is not counted in JTRACE_HEAD
and is counted in JTRACE_DROPS. After a JTRACE_SIZE write with the trace queue empty, a burst
of ``DROP_JOBS`` NOPs on four queues completes while every write response takes
``DROP_WR_LATENCY`` cycles (the trace writes back up behind the records). Once the trace writes
have stopped: JTRACE_HEAD equals the trace records written since the write (monitor),
JTRACE_HEAD + JTRACE_DROPS equals the completion records issued since it (the NOPs), bits 31:16
of JTRACE_DROPS read 0, at least one record was dropped (the construction), and every trace
record written is of a distinct job of the burst, in each queue's ring order, at ring index
k mod 4, with the fields of its completion record.

Each drop against the record queue's state when its completion record was issued (debug unit
page, "Job trace": a record issued while the 4-entry record queue is full, "the trace port has
fallen four records behind", is dropped). A kept record counts as behind until the trace port
has taken its last data beat. Sampled every core cycle at the top level: the queue manager's
record-issued pulse (``qm_rec_evt``, with the record's job_id), and the open handshakes (each
checked to be in the trace ring) and last data beats of the trace writer's port of the write
DMA (``wr[WR_JTRACE]``); one open and one last beat per kept record. At the issue in cycle t
the queue holds at most ``hi`` = records kept before t minus last beats before t - ``SLACK``
and at least ``lo`` = records kept before t minus last beats before t + ``SLACK`` (2 cycles of
pipelining either way). A dropped record needs ``hi >= 4``, a kept one ``lo <= 3``; every
issue of the drop phase is checked. (The page also says "the writer pops it, opens a 64-byte
stream"; read as a pop before the open, a record issued while the writer sends the beats of an
opened record would be kept: the drop rule's wording is the one checked here.)
"""

import os
import sys
import zlib

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampenv.dvd_dbg import AmpDbgAgent, AmpJtraceMonitor  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Opcode, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from dbg_jobs import check_segments, split_len  # noqa: E402

R = regs
LOG2 = 2
JTRACE_DROPS = R.DBG_BASE + 0x034  # register map, debug and performance block
DROP_JOBS = 15  # NOPs per queue in the drop phase (rings of 16)
DROP_WR_LATENCY = 400  # cycles per write response in the drop phase
TRACE_QUEUE = 4  # records of the debug unit's trace record queue
SLACK = 2  # cycles from the record-issued pulse to the queue's full test, at most


class JtraceWatch:
    """Per core cycle: record-issued pulses (cycle, job_id), trace-port opens (cycle, addr) and
    last data beats (cycle)."""

    def __init__(self, dut, cfg):
        port = 2 + cfg.num_clanes + 2 * cfg.num_ilanes + 1  # WR_JTRACE of amp_top
        try:
            self.evt = dut.qm_rec_evt
            self.rec = dut.qm_rec
            self.ov = dut.wr[port].open_valid
            self.orr = dut.wr[port].open_ready
            self.oa = dut.wr[port].open_addr
            self.dv = dut.wr[port].dat_valid
            self.dr = dut.wr[port].dat_ready
            self.dl = dut.wr[port].dat_last
        except (AttributeError, IndexError) as exc:
            raise AssertionError(f"cannot reach qm_rec_evt or wr[{port}] at the top: {exc}")
        self.clk = dut.core_clk_i
        self.cycle = 0
        self.issues = []
        self.opens = []
        self.lasts = []  # cycles of the trace port's last data beats
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            await ReadOnly()
            self.cycle += 1
            if int(self.evt.value):
                self.issues.append((self.cycle, (self.rec.value.to_unsigned() >> 32) & 0xFFFFFFFF))
            if int(self.ov.value) and int(self.orr.value):
                self.opens.append((self.cycle, self.oa.value.to_unsigned()))
            if int(self.dv.value) and int(self.dr.value) and int(self.dl.value):
                self.lasts.append(self.cycle)


def drop_state_problems(issues, opens, lasts, kept_ids, base, log2):
    """Each issue of the phase against the record queue's bounds (see the docstring)."""
    problems = []
    ring = 64 << log2
    for c, a in opens:
        if not base <= a < base + ring:
            problems.append(f"trace port open at {a:#x} (cycle {c}) outside the trace ring")
    pushes = [c for c, j in issues if j in kept_ids]
    if not len(pushes) == len(opens) == len(lasts):
        return problems + [f"{len(pushes)} records kept, {len(opens)} trace opens, "
                           f"{len(lasts)} last beats"]
    for t, j in issues:
        before = sum(1 for c in pushes if c < t)
        hi = before - sum(1 for c in lasts if c < t - SLACK)
        lo = before - sum(1 for c in lasts if c < t + SLACK)
        ctx = (f"{before} kept before, last beats at {[c for c in lasts if c < t][-3:]} and "
               f"next {[c for c in lasts if c >= t][:1]}, kept issues at "
               f"{[c for c in pushes if c < t][-5:]}")
        if j in kept_ids and lo >= TRACE_QUEUE:
            problems.append(f"record of job {j:#x} issued in cycle {t} was kept, yet the trace "
                            f"queue held at least {lo} records ({ctx})")
        if j not in kept_ids and hi < TRACE_QUEUE:
            problems.append(f"record of job {j:#x} issued in cycle {t} was dropped, yet the "
                            f"trace queue held at most {hi} records ({ctx})")
    return problems


@pyuvm.test()
class TbDbgJtrace(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_500_000, "seed": 613, "rd_latency": 30, "wr_latency": 15}

    async def body(self):
        cfg = self.cfg
        d = self.drv
        jobs = JobFactory(self)
        dbg = AmpDbgAgent(self.reg, self.clocks, self.mem, cfg)
        self.watch = JtraceWatch(self.env.dut, cfg)
        base = self.env.map.alloc(64 << LOG2, align=4096, offset=0x40)
        self.jt_base = base
        await dbg.jtrace_setup(base, LOG2)
        mon = AmpJtraceMonitor(self.mem, base, LOG2)
        await self.reg.expect(R.JTRACE_HEAD, 0, what="JTRACE_HEAD after JTRACE_SIZE")
        await self.reg.expect(R.JTRACE_SIZE, LOG2, what="JTRACE_SIZE")
        await d.enable()
        qa = await d.setup_queue(0, 4, msi=True)
        qb = await d.setup_queue(cfg.num_queues - 1, 4, msi=False)
        plain = casegen.text(5, 2500)
        split_n = split_len(cfg, 2, 2, 1024, 500)
        ca = [
            jobs.compress(qa, casegen.text_binary(6, 3000), Fmt.ZLIB, Level.FAST,
                          huff=Huff.DYNAMIC, lanes=1, name="dyn3000"),
            jobs.decompress(qa, zlib.compress(plain, 6), Fmt.ZLIB, plain=plain, name="inf"),
            jobs.compress(qa, b"abc", Fmt.RAW, level=3, access=False, name="bad-level"),
            jobs.compress(qa, casegen.text_binary(7, split_n), Fmt.GZIP, Level.FAST,
                          huff=Huff.FIXED, lanes=2, prime=1024, cap=2 * split_n,
                          name=f"split{split_n}"),
        ]
        cb = [
            jobs.compress(qb, casegen.binary(8, 5000), Fmt.RAW, Level.DEFAULT,
                          huff=Huff.FIXED, lanes=1, name="fixed5000"),
            jobs.decompress(qb, zlib.compress(casegen.runs(9, 4000), 1), Fmt.ZLIB,
                            plain=casegen.runs(9, 4000), name="inf-runs"),
        ]
        ea = await d.post(qa, [d.nop(qa)])
        ea += await jobs.post(qa, ca)
        ea += await d.post(qa, [d.nop(qa)])
        eb = await d.post(qb, [d.nop(qb)])
        eb += await jobs.post(qb, cb)
        eb += await d.post(qb, [d.nop(qb), d.nop(qb)])
        await d.wait_idle([qa, qb], timeout_cycles=2_000_000)
        jobs.check_all(ca + cb)
        check_segments(cfg, ca[3], 2)
        entries = ea + eb
        n_jobs = len(entries)
        # The trace record follows the completion record: allow the last one to land.
        await d.wait_until(lambda: len(mon.records) >= n_jobs, 20_000, "job trace records")
        problems = []
        recs = mon.records
        if len(recs) != n_jobs:
            problems.append(f"{len(recs)} job trace records for {n_jobs} completion records")
        by_job = {e.desc.job_id: e for e in entries}
        seen = {}
        for k, (slot, _, t) in enumerate(recs):
            where = f"trace record {k} (ring index {slot}, job_id {t.job_id:#x})"
            if slot != k % (1 << LOG2):
                problems.append(f"{where}: written at ring index {slot}, expected {k % 4}")
            e = by_job.get(t.job_id)
            if e is None:
                problems.append(f"{where}: no such job")
                continue
            if t.job_id in seen:
                problems.append(f"{where}: second record of the job")
            seen[t.job_id] = k
            c = e.record
            for name, want in (("status", int(c.status)), ("err", int(c.err)),
                               ("qid", e.q), ("bytes_consumed", c.bytes_consumed),
                               ("bytes_produced", c.bytes_produced),
                               ("start_cycle", c.start_cycle), ("end_cycle", c.end_cycle),
                               ("desc_index", e.slot), ("opcode", int(e.desc.opcode))):
                got = getattr(t, name)
                if got != want:
                    problems.append(f"{where}: {name} {got:#x}, completion record {want:#x}")
            if t.tag >= cfg.dcache_entries or not t.reserved_zero():
                problems.append(f"{where}: tag byte {t.tag_byte:#x} or reserved bytes not zero")
            op = e.desc.opcode
            ran = c.status != Status.INVALID_DESC
            if op == Opcode.COMPRESS and ran:
                nseg = len(e.expected.detail.segments)
                mask = t.clane_mask
                if bin(mask).count("1") != nseg or mask >> cfg.num_clanes:
                    problems.append(f"{where}: clane_mask {mask:#x} for {nseg} segments on "
                                    f"{cfg.num_clanes} lanes")
            elif t.clane_mask != 0:
                problems.append(f"{where}: clane_mask {t.clane_mask:#x}, expected 0")
            if op == Opcode.DECOMPRESS:
                if t.ilane >= cfg.num_ilanes:
                    problems.append(f"{where}: ilane {t.ilane} of {cfg.num_ilanes}")
            elif t.ilane != 0xFF:
                problems.append(f"{where}: ilane {t.ilane:#x}, expected 0xff")
        for qs, es in ((qa, ea), (qb, eb)):
            order = [seen.get(e.desc.job_id, -1) for e in es]
            if order != sorted(order):
                problems.append(f"queue {qs.q}: trace records out of ring order: {order}")
        head = await self.reg.read_ok(R.JTRACE_HEAD)
        if head != n_jobs:
            problems.append(f"JTRACE_HEAD {head}, expected {n_jobs}")
        drops = await self.reg.read_ok(JTRACE_DROPS)
        if head + drops != n_jobs:
            problems.append(f"JTRACE_HEAD {head} + JTRACE_DROPS {drops}, expected {n_jobs} "
                            f"completion records")
        # Disabled: no record, JTRACE_HEAD and JTRACE_DROPS hold
        await self.reg.write_ok(R.JTRACE_CTRL, 0)
        await d.post(qa, [d.nop(qa)])
        await d.wait_idle([qa], timeout_cycles=20_000)
        await self.clocks.core_wait(500)
        if len(mon.records) != len(recs) or await self.reg.read_ok(R.JTRACE_HEAD) != n_jobs:
            problems.append("a job trace record was written with JTRACE_CTRL.ENABLE = 0")
        if await self.reg.read_ok(JTRACE_DROPS) != drops:
            problems.append("JTRACE_DROPS changed with JTRACE_CTRL.ENABLE = 0")
        # JTRACE_SIZE write: JTRACE_HEAD and JTRACE_DROPS 0, next record at index 0
        n_before = len(mon.records)
        await self.reg.write_ok(R.JTRACE_SIZE, LOG2)
        await self.reg.expect(R.JTRACE_HEAD, 0, what="JTRACE_HEAD after a JTRACE_SIZE write")
        await self.reg.expect(JTRACE_DROPS, 0, what="JTRACE_DROPS after a JTRACE_SIZE write")
        await self.reg.write_ok(R.JTRACE_CTRL, R.JTRACE_CTRL_ENABLE)
        e = (await d.post(qb, [d.nop(qb)]))[0]
        await d.wait_idle([qb], timeout_cycles=20_000)
        await d.wait_until(lambda: len(mon.records) > n_before, 20_000, "the last trace record")
        slot, _, t = mon.records[-1]
        if slot != 0 or t.job_id != e.desc.job_id:
            problems.append(f"after JTRACE_SIZE: record of job {t.job_id:#x} at index {slot}, "
                            f"expected job {e.desc.job_id:#x} at 0")
        await self.reg.expect(R.JTRACE_HEAD, 1, what="JTRACE_HEAD after one more record")
        problems += await self.drop_phase(mon, [qa, qb])
        print(f"[{cfg.name}] {len(mon.records)} job trace records checked, {len(problems)} "
              f"problems", flush=True)
        for p in problems[:20]:
            self.log.error("%s", p)
        assert not problems, f"{len(problems)} problems; first: {problems[0]}"

    async def drop_phase(self, mon, queues):
        """Records dropped while the trace queue is full (see the docstring)."""
        cfg = self.cfg
        d = self.drv
        problems = []
        ids = {qs.q for qs in queues}
        for q in range(cfg.num_queues):
            if len(queues) == 4:
                break
            if q not in ids:
                queues.append(await d.setup_queue(q, 4, msi=q % 2 == 0))
        # The trace queue is empty: the last record of the previous phase was written.
        await self.reg.write_ok(R.JTRACE_SIZE, LOG2)
        await self.reg.expect(R.JTRACE_HEAD, 0, what="JTRACE_HEAD before the drop phase")
        await self.reg.expect(JTRACE_DROPS, 0, what="JTRACE_DROPS before the drop phase")
        n_before = len(mon.records)
        n_issues = len(self.watch.issues)
        n_opens = len(self.watch.opens)
        n_lasts = len(self.watch.lasts)
        lat = self.mem.cfg.wr_latency
        self.mem.cfg.wr_latency = DROP_WR_LATENCY
        burst = {}
        for qs in queues:
            burst[qs.q] = await d.post(qs, [d.nop(qs, irq=1) for _ in range(DROP_JOBS)],
                                       doorbell=False)
        for qs in queues:
            await d.doorbell(qs)
        await d.wait_idle(queues, timeout_cycles=200_000)
        self.mem.cfg.wr_latency = lat
        # The trace writes have stopped when no record was written for 4 write latencies.
        last = -1
        while len(mon.records) != last:
            last = len(mon.records)
            await self.clocks.core_wait(4 * DROP_WR_LATENCY)
        new = mon.records[n_before:]
        n_issued = sum(len(es) for es in burst.values())
        head = await self.reg.read_ok(R.JTRACE_HEAD)
        drops = await self.reg.read_ok(JTRACE_DROPS)
        self.log.info("drop phase: %d completion records, %d trace records written, "
                      "JTRACE_HEAD %d, JTRACE_DROPS %d", n_issued, len(new), head, drops)
        print(f"[{cfg.name}] drop phase: {n_issued} completion records, {len(new)} job trace "
              f"records written, JTRACE_HEAD {head}, JTRACE_DROPS {drops}", flush=True)
        if drops >> 16:
            problems.append(f"JTRACE_DROPS {drops:#x}: bits 31:16 not zero")
        if head != len(new):
            problems.append(f"drop phase: JTRACE_HEAD {head}, {len(new)} trace records written")
        if head + drops != n_issued:
            problems.append(f"drop phase: JTRACE_HEAD {head} + JTRACE_DROPS {drops}, expected "
                            f"{n_issued} completion records")
        if drops == 0:
            problems.append("test construction: no job trace record was dropped in the drop "
                            "phase")
        by_job = {e.desc.job_id: e for es in burst.values() for e in es}
        seen = {}
        for k, (slot, _, t) in enumerate(new):
            where = f"drop phase trace record {k} (ring index {slot}, job_id {t.job_id:#x})"
            if slot != k % (1 << LOG2):
                problems.append(f"{where}: written at ring index {slot}, expected "
                                f"{k % (1 << LOG2)}")
            e = by_job.get(t.job_id)
            if e is None or t.job_id in seen:
                problems.append(f"{where}: not a job of the burst, or its second record")
                continue
            seen[t.job_id] = k
            c = e.record
            for name, want in (("status", int(c.status)), ("qid", e.q),
                               ("start_cycle", c.start_cycle), ("end_cycle", c.end_cycle),
                               ("desc_index", e.slot)):
                if getattr(t, name) != want:
                    problems.append(f"{where}: {name} {getattr(t, name):#x}, completion "
                                    f"record {want:#x}")
        for q, es in burst.items():
            order = [seen[e.desc.job_id] for e in es if e.desc.job_id in seen]
            if order != sorted(order):
                problems.append(f"drop phase, queue {q}: trace records out of ring order")
        issues = self.watch.issues[n_issues:]
        opens = self.watch.opens[n_opens:]
        if len(issues) != n_issued or {j for _, j in issues} != set(by_job):
            problems.append(f"drop phase: {len(issues)} record-issued pulses seen for "
                            f"{n_issued} completion records of the burst")
        lasts = self.watch.lasts[n_lasts:]
        state = drop_state_problems(issues, opens, lasts, set(seen), self.jt_base, LOG2)
        print(f"[{cfg.name}] drop phase: {len(issues)} issues checked against the trace queue "
              f"state, {n_issued - len(seen)} dropped, {len(state)} problems", flush=True)
        return problems + state
