"""Descriptor-fetch errors: SLVERR and DECERR on a ring stop that queue, not the others.

Per the register map's queue behaviour and the IRQ registers: a descriptor read answered SLVERR
(or DECERR) sets QSTATUS.ERROR with CAUSE FETCH_SLV (FETCH_DEC), the QERR_LO/HI bit of the queue
and IRQ_STATUS.QUEUE_ERROR; no record is written for the failed descriptor; jobs fetched before
complete normally (records form a prefix in ring order); the queue reads nothing more while in
error even when QTAIL advances; irq_o = IRQ_STATUS & IRQ_ENABLE (low while disabled, high once
enabled, low again after the W1C); QSTATUS W1C clears ERROR and CAUSE; after RING_SIZE is
rewritten and the error range removed the queue works again. Other queues post and complete
jobs throughout.
"""

import random

import cocotb
import pyuvm
from ampenv import AmpBaseTest, regs
from cocotb.utils import get_sim_time


@pyuvm.test()
class TbFetchError(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 404, "rd_latency": 25, "wr_latency": 10}

    async def background(self, queues, rng, stop):
        """Keep the other queues busy until stop is set."""
        d = self.drv
        while not stop[0]:
            for qs in queues:
                if d.outstanding(qs) + 2 <= qs.size - 1:
                    await d.post(qs, [d.nop(qs, irq=1) for _ in range(rng.randint(1, 2))])
            await self.clocks.core_wait(rng.randrange(20, 150))

    async def wait_error(self, q, cause, timeout_cycles=5_000):
        t_end = int(get_sim_time("ps")) + timeout_cycles * self.clocks.core_period_ps
        while True:
            st = await self.reg.read_ok(regs.qreg(q, regs.QSTATUS))
            if st & regs.QSTATUS_ERROR:
                break
            assert int(get_sim_time("ps")) < t_end, f"queue {q}: QSTATUS.ERROR never set"
        got = (st & regs.QSTATUS_CAUSE_MASK) >> regs.QSTATUS_CAUSE_SHIFT
        assert got == cause, f"queue {q}: QSTATUS {st:#x} CAUSE {got}, expected {cause}"
        lo = await self.reg.read_ok(regs.QERR_LO)
        hi = await self.reg.read_ok(regs.QERR_HI)
        qerr = hi << 32 | lo
        assert qerr >> q & 1, f"QERR bit of queue {q} not set ({qerr:#x})"
        return qerr

    async def wait_irq(self, level, cycles=64):
        for _ in range(cycles):
            if int(self.env.dut.irq_o.value) == level:
                return
            await self.clocks.core_wait(1)
        raise AssertionError(f"irq_o did not go to {level} within {cycles} core cycles")

    async def error_phase(self, qs, resp, cause, n_post, bad_index, irq_enabled):
        """Post n_post descriptors at once; the bad_index-th one's slot answers with resp."""
        d = self.drv
        r = self.reg
        q = qs.q
        bad_slot = (qs.tail + bad_index) % qs.size
        err = self.mem.err_map.add(qs.slot_addr(bad_slot), 64, resp, write=False)
        first_slot = qs.tail
        entries = await d.post(qs, [d.nop(qs, irq=1) for _ in range(n_post)])
        qerr = await self.wait_error(q, cause)
        assert qerr == 1 << q, f"QERR {qerr:#x}: only queue {q} is in error"
        assert err.hits > 0, "the error range was never read"
        await r.expect(regs.IRQ_STATUS, regs.IRQ_QUEUE_ERROR, what="IRQ_STATUS after the error")
        if irq_enabled:
            await self.wait_irq(1)
        else:
            await self.clocks.core_wait(40)
            assert int(self.env.dut.irq_o.value) == 0, "irq_o high while IRQ_ENABLE is 0"
        # Let the jobs fetched before the error finish; the failed one never does.
        await self.clocks.core_wait(1500)
        done = [e for e in entries if e.record is not None]
        assert entries[bad_index] not in done, "record written for the failed descriptor"
        assert done == entries[:len(done)], "records after the error are not a ring-order prefix"
        assert len(done) <= bad_index
        # Stopped: no reads of the ring even with more descriptors posted.
        t0 = int(get_sim_time("ps"))
        more = [d.nop(qs, irq=1) for _ in range(2)]
        for x in more:
            self.mem.write(qs.slot_addr(qs.tail), x.pack())
            qs.tail = (qs.tail + 1) % qs.size
        await d.doorbell(qs)
        await self.clocks.core_wait(800)
        lo = qs.ring_base
        assert not self.mem.reads_in(lo, lo + 64 * qs.size, since_ps=t0), (
            f"queue {q} read its ring while in the error state")
        h = await d.read_qhead(qs)
        assert h == (first_slot + len(done)) % qs.size, (
            f"queue {q}: QHEAD {h} after {len(done)} of {n_post} jobs from slot {first_slot}")
        d.abandon(qs)
        # Interrupt: enable it (if not yet), then W1C.
        if not irq_enabled:
            await r.write_ok(regs.IRQ_ENABLE, regs.IRQ_QUEUE_ERROR)
            await self.wait_irq(1)
        await r.write_ok(regs.IRQ_STATUS, regs.IRQ_QUEUE_ERROR)
        await r.expect(regs.IRQ_STATUS, 0, what="IRQ_STATUS after W1C")
        await self.wait_irq(0)
        # Queue still in error until its own W1C; restart the ring first.
        await r.expect(regs.qreg(q, regs.QSTATUS), regs.QSTATUS_ERROR | cause << 1,
                       mask=regs.QSTATUS_ERROR | regs.QSTATUS_CAUSE_MASK,
                       what="QSTATUS kept after the IRQ_STATUS clear")
        self.mem.err_map.remove(err)
        await d.restart_ring(qs)
        await r.write_ok(regs.qreg(q, regs.QSTATUS), regs.QSTATUS_ERROR)
        await r.expect(regs.qreg(q, regs.QSTATUS), 0,
                       mask=regs.QSTATUS_ERROR | regs.QSTATUS_CAUSE_MASK,
                       what="QSTATUS after W1C")
        await r.expect(regs.QERR_LO, 0, what="QERR_LO after W1C")
        await r.expect(regs.QERR_HI, 0, what="QERR_HI after W1C")
        assert int(self.env.dut.irq_o.value) == 0
        # Works again
        await d.post(qs, [d.nop(qs, irq=1) for _ in range(3)])
        await d.wait_jobs([qs], timeout_cycles=10_000)

    async def body(self):
        d = self.drv
        rng = random.Random(self.tbcfg.seed)
        nq = self.cfg.num_queues
        qa, qb = (5, 40) if nq >= 64 else (0, 1)
        others = [q for q in ((0, 1, nq - 1) if nq >= 64 else range(2, nq))]
        await d.enable()
        A = await d.setup_queue(qa, 3)
        B = await d.setup_queue(qb, 4)
        O = [await d.setup_queue(q, 3) for q in others]
        # Good jobs everywhere first
        for qs in [A, B] + O:
            await d.post(qs, [d.nop(qs) for _ in range(3)])
        await d.wait_jobs(timeout_cycles=10_000)
        stop = [False]
        bg = cocotb.start_soon(self.background(O, rng, stop))
        # SLVERR on the first descriptor of a doorbell, IRQ_ENABLE = 0
        await self.error_phase(A, regs.SLVERR, regs.QERR_FETCH_SLV, 1, 0, irq_enabled=False)
        # DECERR with IRQ_ENABLE = 1
        await self.error_phase(B, regs.DECERR, regs.QERR_FETCH_DEC, 1, 0, irq_enabled=True)
        # SLVERR on the third of four descriptors of one doorbell
        await self.error_phase(A, regs.SLVERR, regs.QERR_FETCH_SLV, 4, 2, irq_enabled=True)
        # DECERR on the second of three
        await self.error_phase(B, regs.DECERR, regs.QERR_FETCH_DEC, 3, 1, irq_enabled=True)
        stop[0] = True
        await bg
        await d.wait_idle(timeout_cycles=20_000)
        for qs in O:
            assert len(qs.done) > 3, f"queue {qs.q} completed only {len(qs.done)} jobs"
