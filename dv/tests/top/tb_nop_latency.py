"""NOP latency: doorbell to completion record visible in host memory, in core cycles.

Host memory with 100-cycle latency (100 core cycles from AR to the first R beat, 100 from the
last W beat to B), no backpressure, 500 MHz core and 200 MHz register clocks. For each of a
series of single NOPs (one doorbell each, MSI on) the test measures from the doorbell write's
acceptance on the AXI4-Lite port (the later of its AW and W handshakes) to the last W beat of
the record, and prints the minimum, mean and maximum with the parts of the path: doorbell to
descriptor AR, AR to the descriptor's last R beat, R to the record's AW, the record's B, and the
B to the MSI AW. Checks: every record against the model; the record never precedes the
descriptor read's latency (causality). The requirements set no NOP latency target; the figure is
reported, not compared.
"""

import pyuvm
from ampenv import AmpBaseTest


@pyuvm.test()
class TbNopLatency(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 200_000, "seed": 606, "rd_latency": 100, "wr_latency": 100}

    async def body(self):
        d = self.drv
        c = self.clocks.core_cycles
        await d.enable()
        qs = await d.setup_queue(0, 4, msi=True)
        rows = []
        for i in range(12):
            (e,) = await d.post(qs, [d.nop(qs, irq=1)])
            t_db = self.reg.accept_ps(e.doorbell)
            await d.wait_jobs([qs], timeout_cycles=5_000)
            slot = qs.slot_addr(e.slot)
            fetch = [b for b in self.mem.reads if b.overlaps(slot, slot + 64) and b.t_addr >= t_db]
            assert fetch, "no descriptor read after the doorbell"
            f = fetch[0]
            t_aw = min(b.t_addr for b in e.record_bursts)
            t_b = e.record_durable_ps()
            total = c(e.t_record_ps - t_db)
            assert e.t_record_ps - f.t_addr >= 100 * self.clocks.core_period_ps, (
                "record written before the descriptor read's latency elapsed")
            rows.append((total, c(f.t_addr - t_db), c(f.t_data - f.t_addr), c(t_aw - f.t_data),
                         c(t_b - e.t_record_ps), c(e.t_msi_ps - t_b)))
            await d.wait_idle([qs])
            await self.clocks.core_wait(200)
        tot = [r[0] for r in rows]
        self.log.info("NOP latency, doorbell accepted to record visible (core cycles, 100-cycle "
                      "memory, %s): min %.0f mean %.1f max %.0f over %d jobs", self.cfg.name,
                      min(tot), sum(tot) / len(tot), max(tot), len(tot))
        n = len(rows)
        parts = [sum(r[k] for r in rows) / n for k in range(1, 6)]
        self.log.info("mean parts: doorbell->AR %.1f, AR->last R %.1f, R->record AW %.1f, "
                      "record W->B %.1f, B->MSI AW %.1f", *parts)
        with open("nop_latency.txt", "w") as fh:
            fh.write(f"config {self.cfg.name} min {min(tot):.0f} mean {sum(tot) / n:.1f} "
                     f"max {max(tot):.0f} core_cycles jobs {n}\n")
