"""Reset of one clock domain alone under traffic: the register domain, then the core domain.

The register unit page ("Resets") lets reg_rst_ni and core_rst_ni be asserted separately, at any
time and under traffic; the register file is reset by core_rst_ni only and the AXI4-Lite
subordinate by reg_rst_ni only, while the two halves of the crossing always reset together.

Register domain alone (three times, at random points, while the queues write records and MSIs
and register reads and writes are in flight): the AXI4-Lite manager is reset with the port, so
the accesses it had in flight are lost; a write in flight is performed or not (SCRATCH then
holds the old or the new value); every access after the release is answered OKAY once the
crossing has left reset, with its own data (no stale response: reads of SCRATCH and of a queue
register held in RAM return their values); the core domain is untouched: the cycle counter runs
on, the register values stay (CONTROL, IRQ_ENABLE, the queue blocks), a queue's error state,
IRQ_STATUS and irq_o stay, and every job in flight completes with its record and MSI checked
against the model.

Core domain alone (three times, once with a long hold): the register file's registers take
their reset values; the AXI4-Lite port keeps answering: an access cut by the reset is answered
SLVERR or OKAY, every access made while the crossing is held in reset is answered SLVERR with
read data 0 within a few register cycles (the bus never hangs); after the release every register
of the global block and of sampled queue blocks reads its reset value (SCRATCH 0: no write
replayed; CYCLE_HI 0; the queue in error is back to EMPTY; IRQ_STATUS 0 and irq_o low), no AXI4
transfer appears for the jobs that were in flight, and new queue set-ups and jobs (NOPs and a
compress job, checked against the model and by zlib) complete. The bound AXI4 and AXI4-Lite
checkers run throughout.
"""

import os
import random
import sys

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest, regs  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

PROBE_MSI_DATA = 0x5EC0DA7A  # MSI_DATA of the probe queue (a RAM register of the queue block)


@pyuvm.test()
class TbResetOneDomain(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 500_000, "seed": 1414, "rd_latency": 30, "rd_jitter": 20,
                "wr_latency": 15, "wr_jitter": 15, "reorder": True}

    def now(self) -> int:
        return int(get_sim_time("ps"))

    # Traffic ----------------------------------------------------------------------------------
    async def reg_traffic(self, rng, stop, log, probe_addr, kinds=(0, 1, 2, 3)):
        """Single accesses in sequence: SCRATCH writes (0) and reads (1), ID reads (2), probe
        reads (3, a queue register that the queue manager answers from RAM)."""
        r = self.reg
        while not stop[0]:
            k = rng.choice(kinds)
            t0 = self.now()
            if k == 0:
                v = rng.getrandbits(32)
                resp, _ = await r.write(regs.SCRATCH, v)
                log.append(("w", regs.SCRATCH, v, resp, t0, self.now()))
            else:
                a = (regs.SCRATCH, regs.ID, probe_addr)[k - 1]
                data, resp = await r.read(a)
                log.append(("r", a, data, resp, t0, self.now()))

    async def job_traffic(self, queues, rng):
        d = self.drv
        while True:
            qs = rng.choice(queues)
            if d.outstanding(qs) + 3 <= qs.size - 1:
                await d.post(qs, [d.nop(qs, irq=rng.random() < 0.6)
                                  for _ in range(rng.randint(1, 3))])
            await self.clocks.core_wait(rng.randrange(5, 60))

    async def guarded(self, coro):
        """Job traffic ends quietly when the core reset cuts one of its register accesses."""
        try:
            await coro
        except AssertionError:
            if not self.in_core_reset:
                raise

    def check_log(self, log, scratch, win, kind):
        """Check the accesses against the reset window; returns the SCRATCH values possible.

        ``win`` = (assert time, release time, crossing ready time). ``scratch``: the set of
        values SCRATCH may hold before the first access of the log.
        """
        t_a, t_rel, t_ready = win
        reg_p = self.clocks.reg_period_ps
        held = []
        possible = set(scratch)
        for op, a, v, resp, t0, t1 in log:
            inside = t1 >= t_a and t0 < t_ready
            where = f"{op} {a:#06x} at {t0 // 1000}..{t1 // 1000} ns ({kind} reset window " \
                    f"{t_a // 1000}..{t_ready // 1000} ns)"
            if not inside:
                assert resp == regs.OKAY, f"{where}: response {resp}, expected OKAY"
            else:
                assert resp in (None, regs.OKAY, regs.SLVERR), f"{where}: response {resp}"
                if kind == "reg":
                    assert resp is not None or t0 < t_rel, f"{where}: flushed after the release"
                else:
                    assert resp is not None, f"{where}: no response (only reg_rst_ni flushes)"
            if kind == "core" and t0 >= t_a + 10 * reg_p and t1 <= t_rel:
                held.append((op, a, v, resp, t0, t1))
                assert resp == regs.SLVERR, f"{where}: {resp} while the core domain is in reset"
                assert op == "w" or v == 0, f"{where}: read data {v:#x} with SLVERR"
                assert t1 - t0 <= 30 * reg_p, (f"{where}: answered after "
                                               f"{(t1 - t0) / reg_p:.0f} register cycles")
            if op == "w":
                if inside and kind == "core":
                    possible = possible | {v, 0}  # performed or not, then reset
                elif resp == regs.OKAY:
                    possible = {v}
                elif resp is None:
                    possible = possible | {v}  # cut by the reset: performed or not
            elif resp == regs.OKAY and a == regs.SCRATCH:
                ok = possible | ({0} if inside and kind == "core" else set())
                assert v in ok, f"{where}: SCRATCH read {v:#x}, expected one of " \
                    f"{sorted(hex(x) for x in ok)}"
                possible = {v}
            elif resp == regs.OKAY and a == regs.ID:
                assert v == regs.ID_VALUE, f"{where}: ID read {v:#x}"
            elif resp == regs.OKAY:
                ok = {PROBE_MSI_DATA} | ({0} if inside and kind == "core" else set())
                assert v in ok, f"{where}: probe MSI_DATA read {v:#x}"
            elif resp == regs.SLVERR:
                assert v == 0, f"{where}: read data {v:#x} with SLVERR"
        if kind == "core":
            possible = {0}
        return possible, held

    # Resets of one domain ----------------------------------------------------------------------
    async def pulse_one(self, sig, clk, hold_cycles, rng, on_asserted=None):
        """Assert one reset at a random point of the periods, hold, release; returns the
        assertion, release and crossing-ready times."""
        await Timer(rng.randrange(1, self.clocks.reg_period_ps), unit="ps")
        sig.value = 0
        t_a = self.now()
        if on_asserted is not None:
            on_asserted()
        await ClockCycles(clk, hold_cycles)
        await Timer(rng.randrange(1, self.clocks.reg_period_ps), unit="ps")
        sig.value = 1
        t_rel = self.now()
        await self.env.resets.wait_out_of_reset()
        return t_a, t_rel, self.now()

    async def reg_round(self, rnd, rng, queues, probe, err_q, scratch):
        d = self.drv
        r = self.reg
        dut = self.env.dut
        # Work for the core domain that outlasts the reset: full doorbells on every queue.
        for qs in queues:
            await d.post(qs, [d.nop(qs, irq=rng.random() < 0.7)
                              for _ in range(qs.size - 1 - d.outstanding(qs))])
        lost = self.sb.lost_to_reset
        rec0 = self.sb.records
        v1, a0, a1 = await r.read_cycle()
        log = []
        stop = [False]
        # Later rounds cut a queue-window read: its late response from the queue manager must
        # be discarded, not given to the next access.
        kinds = (0, 1, 2, 3) if rnd == 0 else (3,)
        t = cocotb.start_soon(self.reg_traffic(rng, stop, log, regs.qreg(probe.q,
                                                                       regs.MSI_DATA), kinds))
        await self.clocks.core_wait(rng.randrange(30, 300))
        win = await self.pulse_one(dut.reg_rst_ni, dut.reg_clk_i, rng.randrange(2, 20), rng)
        await self.clocks.reg_wait(rng.randrange(10, 40))
        stop[0] = True
        await t
        rec_in = self.sb.records - rec0
        possible, _ = self.check_log(log, scratch, win, "reg")
        cut = sum(1 for x in log if x[3] is None)
        if rnd:
            assert cut, "test construction: no queue-window read was cut by the reset"
        self.log.info("register-domain reset %d: %d accesses (%d cut), %d records meanwhile",
                      rnd, len(log), cut, rec_in)
        # Core-domain state is untouched.
        v = await r.read_ok(regs.SCRATCH)
        assert v in possible, f"SCRATCH {v:#x} after the register-domain reset, expected one " \
            f"of {sorted(hex(x) for x in possible)}"
        await r.expect(regs.CONTROL, regs.CONTROL_ENABLE, what="CONTROL kept")
        await r.expect(regs.IRQ_ENABLE, regs.IRQ_QUEUE_ERROR, what="IRQ_ENABLE kept")
        await r.expect(regs.IRQ_STATUS, regs.IRQ_QUEUE_ERROR, what="IRQ_STATUS kept")
        assert int(dut.irq_o.value) == 1, "irq_o dropped by the register-domain reset"
        await r.expect(regs.qreg(err_q.q, regs.QSTATUS), regs.QSTATUS_ERROR
                       | regs.QERR_FETCH_SLV << regs.QSTATUS_CAUSE_SHIFT,
                       mask=regs.QSTATUS_ERROR | regs.QSTATUS_CAUSE_MASK,
                       what="queue error state kept")
        await r.expect(regs.QERR_LO, (1 << err_q.q) & 0xFFFFFFFF, what="QERR_LO kept")
        for qs in queues + [probe]:
            q = qs.q
            await r.expect(regs.qreg(q, regs.RING_BASE_LO), qs.ring_base & 0xFFFFFFC0,
                           what=f"queue {q} RING_BASE_LO kept")
            await r.expect(regs.qreg(q, regs.RING_BASE_HI), qs.ring_base >> 32,
                           what=f"queue {q} RING_BASE_HI kept")
            await r.expect(regs.qreg(q, regs.RING_SIZE), qs.log2size, what=f"queue {q} size")
            await r.expect(regs.qreg(q, regs.MSI_ADDR_LO), qs.msi_addr & 0xFFFFFFFC,
                           what=f"queue {q} MSI_ADDR_LO kept")
            await r.expect(regs.qreg(q, regs.MSI_DATA), qs.msi_data, what=f"queue {q} MSI_DATA")
            await r.expect(regs.qreg(q, regs.QCTRL), regs.QCTRL_ENABLE | regs.QCTRL_MSI_ENABLE,
                           what=f"queue {q} QCTRL kept")
        v2, b0, b1 = await r.read_cycle()
        T = self.clocks.core_period_ps
        lo = (b0 - a1) // T - 1
        hi = (b1 - a0) // T + 1
        assert lo <= v2 - v1 <= hi, (f"cycle counter advanced {v2 - v1} across the register-"
                                     f"domain reset, reads bracket {lo}..{hi} core cycles")
        # Every job in flight completes (checked by the scoreboard); nothing was lost.
        await d.wait_idle(queues, timeout_cycles=60_000)
        assert self.sb.lost_to_reset == lost
        assert rec_in > 0, "no record was written while the register domain was reset"
        return {v}

    async def core_round(self, rnd, rng, hold, queues, probe_q, scratch):
        dut = self.env.dut
        log = []
        stop = [False]
        jobs = JobFactory(self)
        c = jobs.compress(queues[0], casegen.KINDS["text"](1400 + rnd, 6000), Fmt.ZLIB,
                          Level.FAST, name="cut by the core reset")
        await jobs.post(queues[0], [c])
        self.in_core_reset = False
        tasks = [cocotb.start_soon(self.guarded(self.job_traffic(queues, rng)))]
        t_reg = cocotb.start_soon(self.reg_traffic(rng, stop, log, regs.qreg(probe_q,
                                                                           regs.MSI_DATA)))
        await self.clocks.core_wait(rng.randrange(100, 600))
        rec_before = self.sb.records
        stoppers = []

        # Stop the register traffic shortly before the release, so that every access falls
        # before the reset window or in it.
        async def stopper():
            await ClockCycles(dut.core_clk_i, max(1, hold - 2))
            stop[0] = True

        def cut():
            self.in_core_reset = True
            for x in tasks:
                x.cancel()
            self.env.forget_jobs()
            stoppers.append(cocotb.start_soon(stopper()))

        win = await self.pulse_one(dut.core_rst_ni, dut.core_clk_i, hold, rng, on_asserted=cut)
        self.last_core_release = win[1]
        for x in stoppers:
            await x
        await t_reg
        self.in_core_reset = False
        _, held = self.check_log(log, scratch, win, "core")
        self.log.info("core-domain reset %d (hold %d cycles) after %d records: %d accesses, %d "
                      "answered SLVERR while held", rnd, hold, rec_before, len(log), len(held))
        if hold >= 200:
            assert len(held) >= 3, (f"test construction: only {len(held)} accesses while the "
                                    f"core domain was held in reset")
        await self.after_core_reset()

    async def after_core_reset(self):
        r = self.reg
        dut = self.env.dut
        self.mem.err_map.clear()
        # CYCLE_HI first: 0 until the first CYCLE_LO read after the reset.
        await r.expect(regs.CYCLE_HI, 0, what="CYCLE_HI after the core reset")
        for a in (regs.CONTROL, regs.SCRATCH, regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.QERR_LO,
                  regs.QERR_HI):
            await r.expect(a, 0, what=f"{a:#06x} after the core-domain reset")
        await r.expect(regs.STATUS, regs.STATUS_IDLE, what="STATUS after the core-domain reset")
        await r.expect(regs.ID, regs.ID_VALUE, what="ID after the core-domain reset")
        for q in sorted(self.sample_q):
            for off in range(0, 4 * regs.QBLOCK_WORDS, 4):
                want = regs.QSTATUS_EMPTY if off == regs.QSTATUS else 0
                await r.expect(regs.qreg(q, off), want, what=f"queue {q} {off:#x} after the "
                               f"core-domain reset")
        assert int(dut.irq_o.value) == 0, "irq_o high after the core-domain reset"
        # The counter restarts from 0 a few cycles after the release; the read samples it
        # between its issue (t0) and its response (t1).
        v, t0, t1 = await r.read_cycle()
        T = self.clocks.core_period_ps
        lo = (t0 - self.last_core_release) // T - 8
        hi = (t1 - self.last_core_release) // T + 1
        assert lo <= v <= hi, (f"cycle counter {v} at a read {lo}..{hi} core cycles after the "
                               f"release of the core reset")
        n_rd, n_wr = len(self.mem.reads), len(self.mem.writes)
        await self.clocks.core_wait(600)
        assert len(self.mem.reads) == n_rd and len(self.mem.writes) == n_wr, (
            "AXI4 transfers after the core-domain reset with nothing configured")

    async def setup(self, qids, sizes):
        d = self.drv
        await d.enable()
        return [await d.setup_queue(q, s, msi=True) for q, s in zip(qids, sizes)]

    async def body(self):
        d = self.drv
        r = self.reg
        rng = random.Random(self.tbcfg.seed)
        nq = self.cfg.num_queues
        self.in_core_reset = False
        if nq >= 64:
            qids, probe_q, err_qid = [3, 20, 47], 60, 9
        else:
            qids, probe_q, err_qid = [0, 1], 2, 3
        self.sample_q = {0, nq - 1, err_qid, probe_q} | set(qids)
        queues = await self.setup(qids, [5, 4, 3][:len(qids)])
        probe = await d.setup_queue(probe_q, 2, msi=True, msi_data=PROBE_MSI_DATA)
        # A queue in its error state (descriptor fetch SLVERR), with the interrupt enabled.
        err_q = await d.setup_queue(err_qid, 2, msi=True)
        self.mem.err_map.add(err_q.slot_addr(0), 64, regs.SLVERR, write=False)
        await r.write_ok(regs.IRQ_ENABLE, regs.IRQ_QUEUE_ERROR)
        await d.post(err_q, [d.nop(err_q)])
        for _ in range(200):
            if int(self.env.dut.irq_o.value):
                break
            await self.clocks.core_wait(8)
        assert int(self.env.dut.irq_o.value) == 1, "test construction: no queue error raised"
        d.abandon(err_q)
        await r.write_ok(regs.SCRATCH, 0x0DDC0FFE)
        scratch = {0x0DDC0FFE}
        for rnd in range(3):
            scratch = await self.reg_round(rnd, rng, queues, probe, err_q, scratch)
        # Core domain alone: a long hold, then two short ones at other points.
        for rnd, hold in enumerate((400, rng.randrange(3, 40), rng.randrange(3, 40))):
            if rnd:
                queues = await self.setup(qids, [4, 3, 5][:len(qids)])
                await d.setup_queue(probe_q, 2, msi=True, msi_data=PROBE_MSI_DATA)
            await self.core_round(rnd, rng, hold, queues, probe_q, scratch)
            scratch = {0}
        # Everything works again after the last core-domain reset.
        jobs = JobFactory(self)
        queues = await self.setup(qids, [3, 4, 2][:len(qids)])
        cases = [jobs.compress(queues[0], casegen.KINDS["mixed"](1499, 5000), Fmt.GZIP,
                               Level.DEFAULT, name="after the core resets")]
        await jobs.post(queues[0], cases)
        for qs in queues:
            await d.post(qs, [d.nop(qs, irq=1) for _ in range(min(3, qs.size - 2))])
        await d.wait_idle(queues, timeout_cycles=60_000)
        jobs.check_all(cases)
        await r.write_ok(regs.SCRATCH, 0x2468ACE0)
        await r.expect(regs.SCRATCH, 0x2468ACE0, what="SCRATCH at the end")
        assert self.sb.lost_to_reset > 0, "no core-domain reset hit a job in flight"
