"""Queue errors that overlap: a second error on a queue in error, and two queues in error.

Per the register map (IRQ registers, queue behaviour) and the queue manager page ("Errors"):

- One doorbell of three NOPs on queue P whose third descriptor read answers SLVERR and whose
  second record write answers SLVERR, with 300-cycle write responses: the fetch error comes
  first (CAUSE FETCH_SLV, IRQ_STATUS set); IRQ_STATUS is cleared before the record error. The
  record error (its write may already be in flight, its error response comes after the fetch
  error) on the queue already in error keeps the first cause, raises no new QUEUE_ERROR
  event (the queue does not enter the error state again: IRQ_STATUS stays 0, irq_o low), and
  leaves QHEAD at the failing job; the first NOP's record is written, the second's and third's
  are not.
- Queue R then fails an MSI write while P is still in error: QERR_LO/HI show both queues,
  IRQ_STATUS is set again and irq_o rises; after the W1C of IRQ_STATUS, irq_o is low although
  both queues are still in error (the bit records events, not the error level). The W1C of P's
  ERROR leaves R's; each queue is restarted (RING_SIZE, then W1C of ERROR) and completes new
  jobs. A third queue completes NOP jobs throughout. Records against the model.
"""

import pyuvm
from ampenv import AmpBaseTest, regs
from cocotb.utils import get_sim_time

ERR_FIELDS = regs.QSTATUS_ERROR | regs.QSTATUS_CAUSE_MASK


@pyuvm.test()
class TbQerrMulti(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 200_000, "seed": 1919, "rd_latency": 30, "wr_latency": 20}

    def now(self) -> int:
        return int(get_sim_time("ps"))

    async def qerr(self) -> int:
        lo = await self.reg.read_ok(regs.QERR_LO)
        hi = await self.reg.read_ok(regs.QERR_HI)
        return hi << 32 | lo

    async def qstatus(self, qs) -> int:
        return await self.reg.read_ok(regs.qreg(qs.q, regs.QSTATUS))

    async def wait_status(self, qs, timeout_cycles=5_000):
        t_end = self.now() + timeout_cycles * self.clocks.core_period_ps
        while True:
            st = await self.qstatus(qs)
            if st & regs.QSTATUS_ERROR:
                return st
            assert self.now() < t_end, f"queue {qs.q}: no error"

    async def wait_irq(self, level, cycles=64):
        for _ in range(cycles):
            if int(self.env.dut.irq_o.value) == level:
                return
            await self.clocks.core_wait(1)
        raise AssertionError(f"irq_o did not go to {level} within {cycles} core cycles")

    async def restart(self, qs):
        d = self.drv
        r = self.reg
        d.abandon(qs)
        qs.msi_due.clear()
        await d.restart_ring(qs)
        await r.write_ok(regs.qreg(qs.q, regs.QSTATUS), regs.QSTATUS_ERROR)
        await r.expect(regs.qreg(qs.q, regs.QSTATUS), regs.QSTATUS_EMPTY,
                       what=f"queue {qs.q} QSTATUS after the restart")

    async def body(self):
        d = self.drv
        r = self.reg
        nq = self.cfg.num_queues
        qp, qr, qo = (3, 36, 63) if nq >= 64 else (0, 1, 3)
        await d.enable()
        await r.write_ok(regs.IRQ_ENABLE, regs.IRQ_QUEUE_ERROR)
        P = await d.setup_queue(qp, 3, msi=False)
        R = await d.setup_queue(qr, 3, msi=True)
        O = await d.setup_queue(qo, 3, msi=True)
        await d.post(O, [d.nop(O, irq=1) for _ in range(3)])

        # Queue P: fetch error, then a record error on the queue already in error.
        self.tbcfg.wr_latency = 300
        n1, n2, n3 = (d.nop(P, irq=0) for _ in range(3))
        self.mem.err_map.add(P.slot_addr(P.tail + 2), 64, regs.SLVERR, write=False)
        rec_err = self.mem.err_map.add(n2.cmpl_addr, 64, regs.SLVERR, read=False, write=True)
        e1, e2, _ = await d.post(P, [n1, n2, n3])
        st = await self.wait_status(P)
        assert st & ERR_FIELDS == regs.QSTATUS_ERROR | regs.QERR_FETCH_SLV << 1, (
            f"QSTATUS {st:#x}: expected the fetch error first")
        # The record write may already be in flight (records of a queue are pipelined); its
        # error response must not have come yet.
        assert not any(b.t_resp is not None and b.resp for b in self.mem.writes_in(
            n2.cmpl_addr, n2.cmpl_addr + 64)), "test construction: the record error came first"
        await self.wait_irq(1)
        await r.write_ok(regs.IRQ_STATUS, regs.IRQ_QUEUE_ERROR)
        await r.expect(regs.IRQ_STATUS, 0, what="IRQ_STATUS after the W1C")
        await self.wait_irq(0)
        t_end = self.now() + 5_000 * self.clocks.core_period_ps
        while not any(b.t_resp is not None and b.resp for b in self.mem.writes_in(
                n2.cmpl_addr, n2.cmpl_addr + 64)):
            assert self.now() < t_end, "the second record's write never got its response"
            await self.clocks.core_wait(20)
        await self.clocks.core_wait(200)
        self.tbcfg.wr_latency = 20
        await r.expect(regs.qreg(P.q, regs.QSTATUS), st, mask=ERR_FIELDS,
                       what="QSTATUS of P after its record error (first cause kept)")
        await r.expect(regs.IRQ_STATUS, 0, what="IRQ_STATUS after an error of a queue in error")
        assert int(self.env.dut.irq_o.value) == 0, "irq_o high with IRQ_STATUS 0"
        assert e1.record is not None and e2.record is None, "records of P: expected only the first"
        assert self.mem.read(n2.cmpl_addr, 64) == bytes(64)
        h = await d.read_qhead(P)
        assert h == e2.slot, f"QHEAD of P {h}, expected the failing record's slot {e2.slot}"
        assert await self.qerr() == 1 << P.q

        # Queue R: MSI error while P is in error.
        await d.wait_jobs([O], timeout_cycles=10_000)
        self.mem.err_map.add(R.msi_addr, 4, regs.DECERR, read=False, write=True)
        await d.post(R, [d.nop(R, irq=1), d.nop(R, irq=1)])
        await d.post(O, [d.nop(O, irq=1) for _ in range(3)])
        st_r = await self.wait_status(R)
        assert st_r & ERR_FIELDS == regs.QSTATUS_ERROR | regs.QERR_MSI_WR << 1
        assert await self.qerr() == 1 << P.q | 1 << R.q, "QERR does not show both queues"
        await r.expect(regs.IRQ_STATUS, regs.IRQ_QUEUE_ERROR, what="IRQ_STATUS after R's error")
        await self.wait_irq(1)
        await r.write_ok(regs.IRQ_STATUS, regs.IRQ_QUEUE_ERROR)
        await self.wait_irq(0)
        await self.clocks.core_wait(100)
        assert int(self.env.dut.irq_o.value) == 0, "irq_o high again with both queues in error"
        await r.expect(regs.IRQ_STATUS, 0, what="IRQ_STATUS with two queues still in error")
        # P: ring restarted first (its fetch pointer is at the failed descriptor), then the W1C
        # of its ERROR, which leaves R's.
        self.mem.err_map.clear()
        d.abandon(P)
        await d.restart_ring(P)
        await r.write_ok(regs.qreg(P.q, regs.QSTATUS), regs.QSTATUS_ERROR)
        await r.expect(regs.qreg(P.q, regs.QSTATUS), regs.QSTATUS_EMPTY,
                       what="QSTATUS of P after the restart")
        assert await self.qerr() == 1 << R.q, "QERR after the W1C of P's error"
        await r.expect(regs.qreg(R.q, regs.QSTATUS), st_r, mask=ERR_FIELDS,
                       what="QSTATUS of R after P's W1C")
        await self.restart(R)
        await d.post(P, [d.nop(P, irq=0) for _ in range(3)])
        await d.post(R, [d.nop(R, irq=1) for _ in range(3)])
        await d.post(O, [d.nop(O, irq=1) for _ in range(3)])
        await d.wait_idle([P, R, O], timeout_cycles=20_000)
        assert await self.qerr() == 0
        assert len(O.done) == 9
