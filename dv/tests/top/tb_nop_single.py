"""NOP jobs on one queue at a time: record fields, QHEAD, MSI address and data, cycle stamps.

Per the formats page and the register map: every record (queue, job_id, desc_index, status OK,
err NONE, zero counts and checksum, done, reserved zero) against the model's expected result;
QHEAD after each job; no descriptor fetch while the fetch pointer equals QTAIL; the MSI write
(4 bytes of MSI_DATA at MSI_ADDR, after the record's B response) only with QCTRL.MSI_ENABLE and
flag_irq both set; a new MSI_DATA takes effect; the cycle stamps lie between the descriptor's
arrival and the record's AW, on the CYCLE_LO/HI time base. Queue 0 with a 4 KiB-aligned ring and
the last queue with a ring that crosses a 4 KiB boundary, 64-bit MSI and ring addresses.
"""

import pyuvm
from ampenv import AmpBaseTest, regs
from cocotb.utils import get_sim_time


@pyuvm.test()
class TbNopSingle(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 200_000, "seed": 202, "rd_latency": 24, "wr_latency": 12}

    async def quiet(self, cycles: int = 300):
        """No AXI activity for a while: the queue must not fetch past QTAIL."""
        n_rd = len(self.mem.reads)
        n_wr = len(self.mem.writes)
        await self.clocks.core_wait(cycles)
        assert len(self.mem.reads) == n_rd, "descriptor read with fetch pointer == QTAIL"
        assert len(self.mem.writes) == n_wr, "AXI write with no job outstanding"

    def check_stamps(self, e, cal):
        """start_cycle after the descriptor data returned, end_cycle before the record's AW."""
        v, t0, t1 = cal
        T = self.clocks.core_period_ps
        rec = e.record
        slot_lo = e.desc_slot_addr
        fetch = [b for b in self.mem.reads
                 if b.overlaps(slot_lo, slot_lo + 64) and b.t_data is not None
                 and b.t_addr >= e.t_doorbell]
        assert fetch, f"slot {e.slot}: no descriptor read after its doorbell"
        t_desc = min(b.t_data for b in fetch)
        t_aw = min(b.t_addr for b in e.record_bursts)
        c_min = v + (t_desc - t1) // T - 1
        c_max = v + (t_aw - t0) // T + 1
        assert rec.start_cycle >= c_min, (f"slot {e.slot}: start_cycle {rec.start_cycle} before "
                                          f"the descriptor returned (cycle >= {c_min})")
        assert rec.end_cycle <= c_max, (f"slot {e.slot}: end_cycle {rec.end_cycle} after the "
                                        f"record's AW (cycle <= {c_max})")

    async def run_queue(self, qs, n_jobs, cal):
        d = self.drv
        for i in range(n_jobs):
            (e,) = await d.post(qs, [d.nop(qs, irq=1)])
            e.t_doorbell = self.reg.accept_ps(e.doorbell)
            e.desc_slot_addr = qs.slot_addr(e.slot)
            await d.wait_jobs([qs], timeout_cycles=5_000)
            await d.wait_idle([qs], timeout_cycles=1_000)
            self.check_stamps(e, cal)
            lat = self.clocks.core_cycles(e.t_record_ps - e.t_doorbell)
            self.log.info("queue %d slot %d: record %.0f core cycles after the doorbell, "
                          "stamps %d..%d", qs.q, e.slot, lat, e.record.start_cycle,
                          e.record.end_cycle)
            await self.quiet()

    async def body(self):
        d = self.drv
        r = self.reg
        nq = self.cfg.num_queues
        await d.enable()
        cal = await r.read_cycle()

        # Queue 0: ring of 16 on a 4 KiB boundary; wraps once
        q0 = await d.setup_queue(0, 4, msi=True)
        await self.run_queue(q0, 18, cal)
        await r.expect(regs.qreg(0, regs.QHEAD), 18 % 16, what="QHEAD after 18 jobs")

        # flag_irq = 0: no MSI
        (e,) = await d.post(q0, [d.nop(q0, irq=0)])
        await d.wait_idle([q0])
        assert e.msi_burst is None
        # MSI_ENABLE = 0 with flag_irq = 1: no MSI
        q0.msi_enable = False
        await d.write_qctrl(q0)
        await d.post(q0, [d.nop(q0, irq=1)])
        await d.wait_idle([q0])
        await self.quiet()
        # MSI enabled again with a new MSI_DATA
        q0.msi_enable = True
        q0.msi_data = 0x600DF00D
        await d.write_qctrl(q0)
        await r.write_ok(regs.qreg(0, regs.MSI_DATA), q0.msi_data)
        await self.run_queue(q0, 2, cal)

        # Last queue: ring of 8 that crosses a 4 KiB boundary
        ql = nq - 1
        base = self.env.map.ring(ql) + 0x1000 - 4 * 64
        qn = await d.setup_queue(ql, 3, msi=True, ring_base=base)
        await self.run_queue(qn, 10, cal)
        await r.expect(regs.qreg(ql, regs.QHEAD), 10 % 8, what="QHEAD of the last queue")
        await r.expect(regs.qreg(0, regs.QHEAD), (18 + 4) % 16, what="QHEAD of queue 0 kept")
        assert self.sb.records == 18 + 2 + 2 + 10, f"{self.sb.records} records"
        assert self.sb.msis == 18 + 2 + 10, f"{self.sb.msis} MSI writes"
        assert int(self.env.dut.irq_o.value) == 0, "irq_o high with no error"
        self.log.info("done at %d ns", int(get_sim_time("ns")))
