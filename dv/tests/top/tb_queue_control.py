"""Queue control: enables, RING_SIZE while busy, BUSY and IDLE, large doorbells, QTAIL modulo.

From the register map (queue blocks and queue behaviour) and the integration guide's memory
contract:

- CONTROL.ENABLE = 0: no queue fetches, whatever QTAIL says; setting it starts the fetches.
- QCTRL.ENABLE = 0 on one queue: that queue reads nothing while another queue completes its
  jobs; setting it starts its fetches; clearing it between doorbells stops them again.
- With slow memory (300-cycle reads and write responses): a RING_SIZE write while the queue
  has a fetch outstanding or a job in the descriptor cache is SLVERR with no effect (RING_SIZE,
  QTAIL, QHEAD unchanged); QSTATUS.BUSY is seen while the job is in the cache and STATUS.IDLE
  is 0 meanwhile; both return once the job is done, and RING_SIZE can then be written.
- A doorbell of 2^RING_SIZE - 1 descriptors (more than the 16-entry descriptor cache) that
  wraps the ring, on three queues at once: every job completes in ring order.
- QTAIL is used modulo the ring size: doorbells written as tail + k * 2^RING_SIZE (16 bits)
  post the same descriptors and read back as written; QSTATUS.EMPTY compares modulo the size;
  on a ring of 2^15 entries bit 15 of QTAIL is ignored. Rewriting QTAIL with its value reads
  nothing.
- Every queue of the configuration (64 in the server configuration) posts jobs at once and
  every job completes.

Every record is checked against the model by the scoreboard (per-queue order, fields, MSI).
"""

import pyuvm
from ampenv import AmpBaseTest, regs
from cocotb.utils import get_sim_time


@pyuvm.test()
class TbQueueControl(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 1515, "rd_latency": 20, "wr_latency": 10}

    def now(self) -> int:
        return int(get_sim_time("ps"))

    def ring_reads(self, qs, since_ps):
        return self.mem.reads_in(qs.ring_base, qs.ring_base + 64 * qs.size, since_ps=since_ps)

    async def enables(self):
        d = self.drv
        r = self.reg
        nq = self.cfg.num_queues
        qa = await d.setup_queue(0, 3, msi=True)
        qb = await d.setup_queue(nq - 1, 3, msi=True)
        # CONTROL.ENABLE is 0: nothing is fetched.
        await d.post(qa, [d.nop(qa) for _ in range(3)])
        await d.post(qb, [d.nop(qb) for _ in range(2)])
        await self.clocks.core_wait(600)
        assert not self.mem.reads, "descriptor read with CONTROL.ENABLE = 0"
        await d.enable()
        await d.wait_idle([qa, qb], timeout_cycles=10_000)
        # QCTRL.ENABLE = 0 on qa while qb runs.
        qa.enable = False
        await d.write_qctrl(qa)
        t0 = self.now()
        await d.post(qa, [d.nop(qa) for _ in range(4)])
        await d.post(qb, [d.nop(qb) for _ in range(4)])
        await d.wait_jobs([qb], timeout_cycles=10_000)
        await self.clocks.core_wait(400)
        assert not self.ring_reads(qa, t0), "queue read its ring with QCTRL.ENABLE = 0"
        assert len(qa.pending) == 4
        await r.expect(regs.qreg(qa.q, regs.QSTATUS), 0, mask=regs.QSTATUS_EMPTY,
                       what="QSTATUS.EMPTY of the disabled queue with 4 posted")
        qa.enable = True
        await d.write_qctrl(qa)
        await d.wait_idle([qa, qb], timeout_cycles=10_000)
        # CONTROL.ENABLE cleared again: posted jobs wait until it is set.
        await d.enable(False)
        t0 = self.now()
        await d.post(qb, [d.nop(qb) for _ in range(3)])
        await self.clocks.core_wait(500)
        assert not self.ring_reads(qb, t0), "descriptor read after CONTROL.ENABLE was cleared"
        await d.enable()
        await d.wait_idle([qa, qb], timeout_cycles=10_000)
        return qa, qb

    async def busy_window(self, qs):
        """Slow memory: RING_SIZE SLVERR while the job is in flight; BUSY and not IDLE seen."""
        d = self.drv
        r = self.reg
        q = qs.q
        self.tbcfg.rd_latency = 300
        self.tbcfg.wr_latency = 300
        qs.msi_enable = False
        await d.write_qctrl(qs)
        size0 = await r.read_ok(regs.qreg(q, regs.RING_SIZE))
        (e,) = await d.post(qs, [d.nop(qs, irq=0)])
        tail = qs.tail
        head = await r.read_ok(regs.qreg(q, regs.QHEAD))
        # The fetch is outstanding (300-cycle read): the ring cannot be reconfigured.
        await r.expect_resp_write(regs.qreg(q, regs.RING_SIZE), 4, regs.SLVERR,
                                  what="RING_SIZE write with a fetch outstanding")
        await r.expect(regs.qreg(q, regs.RING_SIZE), size0, what="RING_SIZE after the SLVERR")
        await r.expect(regs.qreg(q, regs.QTAIL), tail, what="QTAIL after the RING_SIZE SLVERR")
        await r.expect(regs.qreg(q, regs.QHEAD), head, what="QHEAD after the RING_SIZE SLVERR")
        st = await r.read_ok(regs.STATUS)
        assert not st & regs.STATUS_IDLE, f"STATUS {st:#x} IDLE with a fetch outstanding"
        busy = idle_low = slverr = 0
        t_end = self.now() + 3000 * self.clocks.core_period_ps

        def in_cache():
            # The entry stays in the cache until the record's B response (MSI disabled).
            return e.record_durable_ps() is None

        while in_cache():
            assert self.now() < t_end, "record not durable with 300-cycle memory"
            s = await r.read_ok(regs.qreg(q, regs.QSTATUS))
            if in_cache() and s & regs.QSTATUS_BUSY:
                busy += 1
                assert not s & regs.QSTATUS_EMPTY, f"QSTATUS {s:#x}: BUSY and EMPTY"
                g = await r.read_ok(regs.STATUS)
                idle_low += in_cache() and not g & regs.STATUS_IDLE
                # Same size: should a late write pass, the ring is restarted below anyway.
                resp, _ = await r.write(regs.qreg(q, regs.RING_SIZE), size0)
                if in_cache():
                    assert resp == regs.SLVERR, "RING_SIZE write OKAY with the job in the cache"
                    slverr += 1
        assert e.record is not None
        assert busy > 0 and idle_low > 0 and slverr > 0, (
            f"QSTATUS.BUSY seen {busy} times, STATUS.IDLE low {idle_low}, SLVERR {slverr}")
        for _ in range(20):
            s = await r.read_ok(regs.qreg(q, regs.QSTATUS))
            if not s & regs.QSTATUS_BUSY:
                break
        assert not s & regs.QSTATUS_BUSY, f"QSTATUS {s:#x}: BUSY after the record's B response"
        await r.expect(regs.qreg(q, regs.RING_SIZE), size0, what="RING_SIZE kept")
        self.tbcfg.rd_latency = 20
        self.tbcfg.wr_latency = 10
        await d.restart_ring(qs)
        await r.expect(regs.qreg(q, regs.QHEAD), 0, what="QHEAD after the RING_SIZE write")
        await r.expect(regs.qreg(q, regs.QSTATUS), regs.QSTATUS_EMPTY, what="QSTATUS after it")
        await r.expect(regs.STATUS, regs.STATUS_IDLE, what="STATUS after the busy window")
        qs.msi_enable = True
        await d.write_qctrl(qs)
        self.log.info("busy window: BUSY seen %d times, RING_SIZE SLVERR %d times", busy, slverr)

    async def large_doorbells(self):
        d = self.drv
        nq = self.cfg.num_queues
        qids = [5, 30, 61] if nq >= 64 else [1, 2, 3]
        queues = [await d.setup_queue(q, 6, msi=True) for q in qids]
        # Move each tail near the end of its ring, then one doorbell of 63 that wraps.
        for k, qs in enumerate(queues):
            n = 50 + 4 * k
            while n:
                m = min(n, 15)
                await d.post(qs, [d.nop(qs, irq=0) for _ in range(m)])
                n -= m
        await d.wait_idle(queues, timeout_cycles=20_000)
        for qs in queues:
            await d.post(qs, [d.nop(qs, irq=(i % 3 == 0)) for i in range(qs.size - 1)],
                         doorbell=False)
        for qs in queues:
            await d.doorbell(qs)
        await d.wait_idle(queues, timeout_cycles=60_000)
        for qs in queues:
            assert qs.posted == 50 + 4 * queues.index(qs) + qs.size - 1

    async def tail_modulo(self, qs):
        d = self.drv
        r = self.reg
        q = qs.q
        for k in (1, 3, 0x10000 // qs.size - 1):
            await d.post(qs, [d.nop(qs) for _ in range(3)], doorbell=False)
            v = (qs.tail + k * qs.size) & 0xFFFF
            await r.write_ok(regs.qreg(q, regs.QTAIL), v)
            await r.expect(regs.qreg(q, regs.QTAIL), v, what="QTAIL as written")
            await d.wait_jobs([qs], timeout_cycles=10_000)
            for _ in range(20):
                h = await d.read_qhead(qs)
                if h == qs.tail:
                    break
            assert h == qs.tail, f"QHEAD {h} after QTAIL {v:#x}, expected {qs.tail}"
            await r.expect(regs.qreg(q, regs.QSTATUS), regs.QSTATUS_EMPTY,
                           what=f"QSTATUS with QTAIL {v:#x} = QHEAD {h} modulo the ring size")
            # The same value again posts nothing.
            t0 = self.now()
            await r.write_ok(regs.qreg(q, regs.QTAIL), v)
            await self.clocks.core_wait(300)
            assert not self.ring_reads(qs, t0), "ring read after QTAIL was rewritten unchanged"

    async def big_ring(self):
        d = self.drv
        r = self.reg
        nq = self.cfg.num_queues
        q = 12 if nq >= 64 else 1
        qs = await d.setup_queue(q, 15, msi=True)
        await d.post(qs, [d.nop(qs) for _ in range(3)], doorbell=False)
        await r.write_ok(regs.qreg(q, regs.QTAIL), qs.tail | 0x8000)
        await d.wait_idle([qs], timeout_cycles=10_000)
        await r.expect(regs.qreg(q, regs.QTAIL), qs.tail | 0x8000, what="QTAIL bit 15")

    async def all_queues(self):
        d = self.drv
        nq = self.cfg.num_queues
        queues = [await d.setup_queue(q, 2, msi=(q % 2 == 0)) for q in range(nq)]
        for qs in queues:
            await d.post(qs, [d.nop(qs, irq=1) for _ in range(2)], doorbell=False)
        for qs in queues:
            await d.doorbell(qs)
        await d.wait_idle(queues, timeout_cycles=60_000)
        for qs in queues:
            assert len(qs.done) >= 2

    async def body(self):
        qa, qb = await self.enables()
        await self.busy_window(qb)
        await self.large_doorbells()
        await self.tail_modulo(qa)
        await self.big_ring()
        await self.all_queues()
        self.log.info("%d records, %d MSI writes", self.sb.records, self.sb.msis)
        assert int(self.env.dut.irq_o.value) == 0, "irq_o high with no error"
