"""A compress result held in the segment scheduler's done register while an inflate lane's done
wins the queue manager's done intake, with a second compress job completing meanwhile.

Per the segment unit page, "Results of the slots are selected round robin into the done
register, which holds tag and result until done.ready", and the queue manager page, "Done
intake: a round robin over cdone and idone[] (ready = grant, so one done per cycle)". A unit
sends its done only after its data writes are durable, so the test lines the dones up through
the write responses: the host memory holds every B response of three small jobs (compress X on
queue 0, compress Y on queue 1, both whole on a lane, and decompress I on queue 2) until all
their data is written, then returns them on a schedule: X's last at cycle T, Y's at T + 1 (or
T - 1), I's at T + d. A first round with d = 0 measures how far apart the records of X and I
land; the rounds after it sweep d over 13 cycles around the offset that puts I's done near
X's done cycle, for each order of X and Y. Before every
round a compress job W alone completes, so that the done intake's last grant is the compress
port and the inflate lane wins the tie. Checks: every record against the model (scoreboard),
every output byte for byte and by zlib, no job left without its record (a lost done hangs its
job: the wait fails), and the bound checkers of the done handshakes.
"""

import os
import sys
import zlib

import cocotb
import pyuvm
from cocotb.utils import get_sim_time

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

HOLD_CYCLES = 10_000_000  # B latency while responses are held (rescheduled before it ends)


@pyuvm.test()
class TbMutDoneHold(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 400_000, "seed": 2202, "rd_latency": 20, "wr_latency": 10}

    def held_bursts(self, case):
        wif = self.mem.write_if
        return [b for b in wif._pending_b if b.overlaps(case.dst, case.dst + case.cap)]

    async def release(self, schedule):
        """Return the held B responses: each (case, cycle offset) gets its bursts due at that
        offset from now, the other held responses at once; in-order B server restarted."""
        wif = self.mem.write_if
        T = self.clocks.core_period_ps
        now = int(get_sim_time("ps"))
        t0 = now + (20 + max(0, -min(off for _, off in schedule))) * T
        mine = set()
        for case, off in schedule:
            # The case's last burst at the offset, the ones before it just before.
            held = self.held_bursts(case)
            for k, b in enumerate(held):
                b.due = t0 + (off - (len(held) - 1 - k)) * T
                mine.add(id(b))
        for b in wif._pending_b:
            if id(b) not in mine:
                b.due = now
        wif._pending_b.sort(key=lambda b: b.due)
        self.mem.cfg.wr_latency = self.tbcfg_wr_latency
        if wif._b_cr is not None:
            wif._b_cr.cancel()
        wif._b_cr = cocotb.start_soon(wif._serve_b())

    async def round(self, jobs, qx, qy, qi, d, n, dy=1):
        drv = self.drv
        w = jobs.compress(qx, bytes(range(48)) * 2, fmt=Fmt.RAW, name=f"W{n}", irq=0)
        await jobs.post(qx, [w])
        await drv.wait_jobs(timeout_cycles=20_000)
        # Hold the B responses of the next three jobs.
        self.mem.cfg.wr_latency = HOLD_CYCLES
        x = jobs.compress(qx, b"the done register holds tag and result " * 2, fmt=Fmt.RAW,
                          name=f"X{n}", irq=0)
        y = jobs.compress(qy, b"until done.ready; the slot is free after " * 2, fmt=Fmt.RAW,
                          name=f"Y{n}", irq=0)
        plain = b"ready is the grant: one done per cycle"
        co = zlib.compressobj(6, zlib.DEFLATED, -15)
        stream = co.compress(plain) + co.flush()
        i = jobs.decompress(qi, stream, fmt=Fmt.RAW, plain=plain, name=f"I{n}", irq=0)
        await jobs.post(qx, [x])
        await jobs.post(qy, [y])
        await jobs.post(qi, [i])
        # Wait until all three jobs' data writes are complete and held.
        for _ in range(400):
            await self.clocks.core_wait(16)
            if all(self.held_bursts(c) for c in (x, y, i)):
                n_w = len(self.mem.writes)
                await self.clocks.core_wait(200)
                if len(self.mem.writes) == n_w:
                    break
        else:
            info = ", ".join(f"{c.name}: {len(self.held_bursts(c))} held, "
                             f"{len(self.mem.writes_in(c.dst, c.dst + c.cap))} written"
                             for c in (x, y, i))
            raise AssertionError(f"round {n}: the jobs' data writes did not all arrive ({info})")
        for c in (x, y, i):
            assert c.entry.record is None, f"{c.name}: record before its B responses"
        await self.release([(x, 0), (y, dy), (i, d)])
        await drv.wait_jobs(timeout_cycles=20_000)
        jobs.check_all([w, x, y, i])
        T = self.clocks.core_period_ps
        gap = (i.entry.record_bursts[0].t_addr - x.entry.record_bursts[0].t_addr) // T
        self.log.info("round %d, Y at %+d, I at %+d: record AW of I %d cycles after X's", n, dy,
                      d, gap)
        return gap

    async def body(self):
        self.tbcfg_wr_latency = self.mem.cfg.wr_latency
        jobs = JobFactory(self)
        drv = self.drv
        await drv.enable()
        qx = await drv.setup_queue(0, 4, msi=False)
        qy = await drv.setup_queue(1, 4, msi=False)
        qi = await drv.setup_queue(2 % self.cfg.num_queues, 4, msi=False)
        gap = await self.round(jobs, qx, qy, qi, 0, 0)
        # I's done lands in X's done cycle near d = -gap (the record path is the same for
        # both); sweep around it.
        n = 1
        for dy in (1, -1):
            for d in range(-gap - 6, -gap + 7):
                await self.round(jobs, qx, qy, qi, d, n, dy)
                n += 1
        await drv.wait_idle(timeout_cycles=20_000)
