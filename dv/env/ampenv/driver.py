"""Driver model: queue set-up, descriptor posting, doorbells and completion waits."""

import logging

from ampmodel import Descriptor
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from . import regs
from .queue_state import AmpQueue
from .dvq_queues import qctrl_value


class AmpDriver:
    """What the block's software driver does, per the integration guide's memory contract.

    ``setup_queue`` programs a ring (base, size, MSI address and data, QCTRL), registers it with
    the scoreboard and monitors, and opens the access policy for its ring (read), its record
    region and its MSI word (write). ``post`` writes descriptors at QTAIL, QTAIL+1, ... (modulo
    the ring size) with their record areas cleared, registers each with the scoreboard, then
    writes the new QTAIL once (one doorbell for many descriptors). It never lets more than
    2^RING_SIZE - 1 descriptors be outstanding. ``wait_idle`` waits until the scoreboard has
    every record and MSI of the posted jobs, then checks QHEAD, QSTATUS and STATUS.
    """

    def __init__(self, reg, mem, sb, rec_mon, msi_mon, mem_map, clocks, model_cfg):
        self.log = logging.getLogger("cocotb.amp.drv")
        self.reg = reg
        self.mem = mem
        self.sb = sb
        self.rec_mon = rec_mon
        self.msi_mon = msi_mon
        self.map = mem_map
        self.clocks = clocks
        self.cfg = model_cfg
        self.job_id = 0x1000
        self.fail_check = None  # callable raising when an error was recorded

    # Set-up --------------------------------------------------------------------------------
    async def enable(self, on: bool = True) -> None:
        await self.reg.write_ok(regs.CONTROL, regs.CONTROL_ENABLE if on else 0)

    async def setup_queue(self, q: int, log2size: int, msi: bool = True, msi_data=None,
                          enable: bool = True, ring_base=None) -> AmpQueue:
        if not 1 <= log2size <= 15:
            raise ValueError("ring size is 2^1 .. 2^15")
        base = self.map.ring(q) if ring_base is None else ring_base
        if msi_data is None:
            msi_data = 0xC0DE0000 | q << 8 | 0x5A
        qs = AmpQueue(q=q, ring_base=base, log2size=log2size, cmpl_base=self.map.records(q),
                      msi_addr=self.map.msi(q), msi_data=msi_data, msi_enable=msi,
                      enable=enable)
        r = self.reg
        await r.write_ok(regs.qreg(q, regs.RING_BASE_LO), base & 0xFFFFFFFF)
        await r.write_ok(regs.qreg(q, regs.RING_BASE_HI), base >> 32)
        await r.write_ok(regs.qreg(q, regs.RING_SIZE), log2size)
        await r.write_ok(regs.qreg(q, regs.MSI_ADDR_LO), qs.msi_addr & 0xFFFFFFFF)
        await r.write_ok(regs.qreg(q, regs.MSI_ADDR_HI), qs.msi_addr >> 32)
        await r.write_ok(regs.qreg(q, regs.MSI_DATA), msi_data)
        await self.write_qctrl(qs)
        self.mem.allow_read(base, 64 * qs.size, f"ring {q}")
        self.mem.allow_write(qs.cmpl_base, self.map.CMPL_STRIDE, f"records {q}")
        self.mem.allow_write(qs.msi_addr, 4, f"msi {q}")
        self.rec_mon.add_region(qs.cmpl_base, self.map.CMPL_STRIDE, q)
        self.msi_mon.watch(q, qs.msi_addr)
        self.sb.add_queue(qs)
        return qs

    async def write_qctrl(self, qs: AmpQueue) -> None:
        # Every field of the queue's state (class, weight and drain too), so that enabling a
        # queue never clears its QoS settings.
        await self.reg.write_ok(regs.qreg(qs.q, regs.QCTRL), qctrl_value(qs))

    async def restart_ring(self, qs: AmpQueue) -> None:
        """Rewrite RING_SIZE: QHEAD, QTAIL and the fetch pointer return to 0."""
        if qs.pending:
            raise RuntimeError("restart_ring with jobs pending")
        await self.reg.write_ok(regs.qreg(qs.q, regs.RING_SIZE), qs.log2size)
        qs.tail = 0
        qs.hw_head = 0
        qs.posted = 0

    # Jobs ------------------------------------------------------------------------------------
    def next_cmpl(self, qs: AmpQueue) -> int:
        a = qs.cmpl_base + 64 * (qs.cmpl_next % self.map.CMPL_SLOTS)
        qs.cmpl_next += 1
        return a

    def next_job_id(self) -> int:
        self.job_id += 1
        return self.job_id

    def nop(self, qs: AmpQueue, irq: int = 1, cmpl_offset: int = 0, **fields) -> Descriptor:
        """A NOP with a fresh record slot (``cmpl_offset`` bytes past a 64-byte boundary)."""
        if not 0 <= cmpl_offset < 64:
            raise ValueError("cmpl_offset is 0..63")
        a = self.next_cmpl(qs) + cmpl_offset
        if cmpl_offset:
            qs.cmpl_next += 1  # the record spills into the next slot
        return Descriptor.nop(cmpl_addr=a, job_id=self.next_job_id(), flag_irq=irq, **fields)

    def outstanding(self, qs: AmpQueue) -> int:
        """Jobs of the queue whose record or MSI the scoreboard has not seen yet."""
        return len(qs.pending) + len(qs.msi_due)

    def in_ring(self, qs: AmpQueue) -> int:
        """Descriptors between the last QHEAD read and QTAIL (slots software may not reuse)."""
        return (qs.tail - qs.hw_head) % qs.size

    async def read_qhead(self, qs: AmpQueue) -> int:
        """Read QHEAD and check it: it never passes a job whose record is not in memory."""
        h = await self.reg.read_ok(regs.qreg(qs.q, regs.QHEAD))
        assert h < qs.size, f"queue {qs.q}: QHEAD {h} outside the ring of {qs.size}"
        not_passed = (qs.tail - h) % qs.size
        assert not_passed >= len(qs.pending), (
            f"queue {qs.q}: QHEAD {h} passed a job whose record is not written "
            f"(tail {qs.tail}, {len(qs.pending)} records pending)")
        qs.hw_head = h
        return h

    async def post(self, qs: AmpQueue, descs, doorbell: bool = True,
                   timeout_cycles: int = 50_000):
        """Write descriptors at the tail and ring the doorbell; returns the job entries.

        Waits (reading QHEAD) until the ring has room: a slot is reused only once QHEAD has
        passed it, and at most 2^RING_SIZE - 1 descriptors are in the ring.
        """
        if len(descs) > qs.size - 1:
            raise ValueError(f"queue {qs.q}: {len(descs)} descriptors exceed a ring of "
                             f"{qs.size}")
        t_end = int(get_sim_time("ps")) + timeout_cycles * self.clocks.core_period_ps
        while qs.size - 1 - self.in_ring(qs) < len(descs):
            await self.read_qhead(qs)
            if qs.size - 1 - self.in_ring(qs) >= len(descs):
                break
            if self.fail_check is not None:
                self.fail_check()
            if int(get_sim_time("ps")) > t_end:
                raise AssertionError(f"queue {qs.q}: time-out waiting for ring space; "
                                     f"{self.pending_summary()}")
            await Timer(32 * self.clocks.core_period_ps, unit="ps")
        entries = []
        for d in descs:
            slot = qs.tail
            self.mem.write(qs.slot_addr(slot), d.pack())
            self.mem.write(d.cmpl_addr, bytes(64))
            entries.append(self.sb.expect(qs, d, slot, self.rec_mon))
            qs.tail = (qs.tail + 1) % qs.size
            qs.posted += 1
        if doorbell:
            k = await self.doorbell(qs)
            for e in entries:
                e.doorbell = k
        return entries

    def abandon(self, qs: AmpQueue):
        """Stop expecting the queue's pending jobs (a queue stopped in the error state).

        Their records are no longer watched, so a record written for one of them later is
        reported as a write to the record region with no pending record.
        """
        dropped = list(qs.pending)
        for e in dropped:
            self.rec_mon.unwatch(e)
        qs.pending.clear()
        return dropped

    async def doorbell(self, qs: AmpQueue) -> int:
        return await self.reg.write_ok(regs.qreg(qs.q, regs.QTAIL), qs.tail)

    async def wait_until(self, cond, timeout_cycles: int, what: str, poll_cycles: int = 16):
        """Wait for cond() in core-cycle polls; fail on time-out or on a recorded error."""
        t_end = int(get_sim_time("ps")) + timeout_cycles * self.clocks.core_period_ps
        while not cond():
            if self.fail_check is not None:
                self.fail_check()
            if int(get_sim_time("ps")) > t_end:
                raise AssertionError(f"time-out after {timeout_cycles} core cycles waiting for "
                                     f"{what}; {self.pending_summary()}")
            await Timer(poll_cycles * self.clocks.core_period_ps, unit="ps")
        if self.fail_check is not None:
            self.fail_check()

    def pending_summary(self, limit: int = 4) -> str:
        """The oldest jobs still waiting for their record or MSI, for time-out messages."""
        out = []
        for qs in self.sb.queues.values():
            for e in list(qs.pending)[:limit]:
                x = e.desc
                out.append(f"q{qs.q} slot {e.slot} job {x.job_id:#x} opcode {int(x.opcode)} "
                           f"no record")
            for e in list(qs.msi_due)[:limit]:
                out.append(f"q{qs.q} slot {e.slot} job {e.desc.job_id:#x} no MSI")
        return "pending: " + (", ".join(out[:3 * limit]) if out else "none")

    async def wait_jobs(self, qs_list=None, timeout_cycles: int = 50_000) -> None:
        qs_list = list(self.sb.queues.values()) if qs_list is None else qs_list
        await self.wait_until(lambda: all(self.outstanding(s) == 0 for s in qs_list),
                              timeout_cycles, "every record and MSI")

    async def wait_idle(self, qs_list=None, timeout_cycles: int = 50_000) -> None:
        """All posted jobs done; then QHEAD == QTAIL, QSTATUS EMPTY and not BUSY, STATUS.IDLE."""
        qs_list = list(self.sb.queues.values()) if qs_list is None else qs_list
        await self.wait_jobs(qs_list, timeout_cycles)
        for qs in qs_list:
            # QHEAD passes a descriptor after its record and MSI; allow a few register reads for
            # that update before requiring it.
            for _ in range(20):
                h = await self.read_qhead(qs)
                if h == qs.tail:
                    break
            assert h == qs.tail, f"queue {qs.q}: QHEAD {h} after all records, expected {qs.tail}"
            st = await self.reg.read_ok(regs.qreg(qs.q, regs.QSTATUS))
            assert st & regs.QSTATUS_EMPTY, f"queue {qs.q}: QSTATUS {st:#x} not EMPTY when idle"
            assert not st & regs.QSTATUS_BUSY, f"queue {qs.q}: QSTATUS {st:#x} BUSY when idle"
            assert not st & regs.QSTATUS_ERROR, f"queue {qs.q}: QSTATUS {st:#x} ERROR"
        for _ in range(20):
            s = await self.reg.read_ok(regs.STATUS)
            if s & regs.STATUS_IDLE:
                break
        assert s & regs.STATUS_IDLE, f"STATUS {s:#x}: not IDLE with no job posted"
