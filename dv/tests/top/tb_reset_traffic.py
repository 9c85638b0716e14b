"""Reset under register and job traffic, then everything works again.

Both resets are asserted (in random order, at random points of the clock periods) while queues
fetch descriptors and write records and MSIs and while register reads and writes cross the
clock domains; then released. Per the integration guide and the register unit's reset rules:
accesses cut by the reset may be lost or answered SLVERR, all others are answered normally; after
the reset every register has its reset value, STATUS is IDLE, no AXI4 transfer appears for the
jobs that were in flight (a record or MSI for them would fall outside every writable region or
match no pending record), and new queue set-ups, jobs and register accesses all work. Five
resets at different points of the traffic; the bound checkers run across them. First, a read
and a write queued during a reset, which the AXI4-Lite manager issues at the first clock edges
after the release, must each be answered (OKAY, or SLVERR while the crossing finishes its reset).
"""

import random

import cocotb
import pyuvm
from ampenv import AmpBaseTest, regs
from cocotb.utils import get_sim_time


@pyuvm.test()
class TbResetTraffic(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 600_000, "seed": 909, "rd_latency": 30, "rd_jitter": 30,
                "wr_latency": 15, "wr_jitter": 15, "reorder": True,
                "pause": {"aw": 0.2, "w": 0.2, "b": 0.2, "ar": 0.2, "r": 0.2}}

    async def job_traffic(self, queues, rng):
        d = self.drv
        while True:
            qs = rng.choice(queues)
            k = min(rng.randint(1, 3), qs.size - 1)
            await d.post(qs, [d.nop(qs, irq=rng.random() < 0.6) for _ in range(k)])
            await self.clocks.core_wait(rng.randrange(5, 60))

    async def reg_traffic(self, rng):
        r = self.reg
        while True:
            v = rng.getrandbits(32)
            resp, _ = await r.write(regs.SCRATCH, v)
            data, rresp = await r.read(regs.SCRATCH)
            if not self.in_reset:
                assert resp == regs.OKAY and rresp == regs.OKAY, (
                    f"SCRATCH access answered {resp}/{rresp} outside a reset")
                assert data == v, f"SCRATCH read {data:#x} after writing {v:#x}"

    async def guarded(self, coro):
        """Run traffic; an access cut by the reset window ends it quietly, nothing else does."""
        try:
            await coro
        except AssertionError:
            if not self.in_reset:
                raise

    async def setup(self, rng):
        d = self.drv
        nq = self.cfg.num_queues
        qids = sorted(rng.sample(range(nq), min(4, nq)))
        await d.enable()
        return [await d.setup_queue(q, rng.choice((2, 3, 4))) for q in qids]

    async def after_reset_checks(self):
        r = self.reg
        for a in (regs.CONTROL, regs.SCRATCH, regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.QERR_LO,
                  regs.QERR_HI):
            await r.expect(a, 0, what=f"{a:#06x} after a reset under traffic")
        await r.expect(regs.STATUS, regs.STATUS_IDLE, what="STATUS after a reset")
        for q in sorted({0, self.cfg.num_queues - 1}):
            for off in range(0, 4 * regs.QBLOCK_WORDS, 4):
                want = regs.QSTATUS_EMPTY if off == regs.QSTATUS else 0
                await r.expect(regs.qreg(q, off), want, what=f"queue {q} {off:#x} after a reset")
        assert int(self.env.dut.irq_o.value) == 0, "irq_o high after a reset"
        n_rd, n_wr = len(self.mem.reads), len(self.mem.writes)
        await self.clocks.core_wait(600)
        assert len(self.mem.reads) == n_rd and len(self.mem.writes) == n_wr, (
            "AXI4 transfers after a reset with nothing configured")

    async def access_at_release(self):
        """A read and a write queued during the reset go out at the first register clock edges
        after reg_rst_ni rises, as AXI allows; each must get its one response."""
        r = self.reg
        tasks = []

        async def queue_later():
            # Two register cycles into the reset, so that the manager's own reset (which
            # flushes its queue) has already happened.
            await self.clocks.reg_wait(2)
            tasks.append(cocotb.start_soon(r.read(regs.ID)))
            tasks.append(cocotb.start_soon(r.write(regs.SCRATCH, 0x5A5A0001)))

        starter = []
        await self.env.resets.pulse(core_cycles=20, reg_cycles=10,
                                    on_asserted=lambda: starter.append(
                                        cocotb.start_soon(queue_later())))
        for _ in range(400):
            if len(tasks) == 2 and all(t.done() for t in tasks):
                break
            await self.clocks.reg_wait(1)
        assert len(tasks) == 2 and all(t.done() for t in tasks), (
            "an AXI4-Lite access issued right after the reset release got no response")
        data, resp = tasks[0].result()
        wresp, _ = tasks[1].result()
        assert resp is not None and wresp is not None, (
            "test construction: the accesses were flushed by the reset instead of waiting")
        assert (resp, data) in ((regs.OKAY, regs.ID_VALUE), (regs.SLVERR, 0)), (
            f"read of ID right after the reset: {resp}/{data:#x}")
        assert wresp in (regs.OKAY, regs.SLVERR), f"write right after the reset: {wresp}"

    async def body(self):
        rng = random.Random(self.tbcfg.seed)
        self.in_reset = False
        await self.access_at_release()
        for rnd in range(5):
            queues = await self.setup(rng)
            tasks = [cocotb.start_soon(self.guarded(self.job_traffic(queues, rng))),
                     cocotb.start_soon(self.guarded(self.reg_traffic(rng)))]
            await self.clocks.core_wait(rng.randrange(200, 2500))
            rec_before = self.sb.records
            self.in_reset = True

            def stop():
                for t in tasks:
                    t.cancel()
                self.env.forget_jobs()
            await self.env.resets.pulse(on_asserted=stop)
            self.in_reset = False
            self.log.info("reset %d at %d ns after %d records", rnd, int(get_sim_time("ns")),
                          rec_before)
            await self.after_reset_checks()
        # Everything works again
        queues = await self.setup(rng)
        for qs in queues:
            for _ in range(3):
                await self.drv.post(qs, [self.drv.nop(qs) for _ in range(min(3, qs.size - 1))])
        await self.drv.wait_idle(queues, timeout_cycles=50_000)
        await self.reg.write_ok(regs.SCRATCH, 0x13579BDF)
        await self.reg.expect(regs.SCRATCH, 0x13579BDF, what="SCRATCH at the end")
        assert self.sb.lost_to_reset > 0, "no reset hit a job in flight"
