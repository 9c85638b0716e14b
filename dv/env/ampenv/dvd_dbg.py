"""Debug agent: the software view of the debug and performance block (register map, "Debug and
performance block"), on top of the register agent.

Counters (event select, clear, freeze, snapshot, load, shadow reads), the job trace ring
(set-up, reading records from host memory), the event trace (arm, trigger, status, entry
reads), halt, step and debug reads. Every access is checked for an OKAY response (a DECERR
from an unbuilt block fails at once). Times of the accesses that take effect at a point
(``CLEAR``, ``SNAPSHOT``) are kept as (issue, response) pairs in picoseconds so that a test can
bracket the core cycle at which they acted.
"""

import logging
from dataclasses import dataclass

from ampmodel.debugview import JobTraceRecord, TraceEntry
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from . import regs


@dataclass
class TraceStatus:
    triggered: bool
    stopped: bool
    wrapped: bool
    wptr: int

    @classmethod
    def of(cls, v: int) -> "TraceStatus":
        return cls(bool(v & regs.TRACE_STATUS_TRIGGERED), bool(v & regs.TRACE_STATUS_STOPPED),
                   bool(v & regs.TRACE_STATUS_WRAPPED), v >> regs.TRACE_STATUS_WPTR_SHIFT)


class AmpDbgAgent:
    """Register-level driver of the debug and performance block."""

    RD_POLL_LIMIT = 200  # DBG_STATUS reads while RD_BUSY before a debug read fails

    def __init__(self, reg, clocks, mem, cfg):
        self.log = logging.getLogger("cocotb.amp.dbg")
        self.reg = reg
        self.clocks = clocks
        self.mem = mem
        self.cfg = cfg
        self.freeze = False
        self.last_clear = None
        self.last_snapshot = None
        self.jtrace_base = None
        self.jtrace_log2 = 0
        self.rd_sel = None  # last DBG_RD_SEL written

    @staticmethod
    def now() -> int:
        return int(get_sim_time("ps"))

    # Counters ---------------------------------------------------------------------------------
    async def select(self, n: int, kind: int, instance: int = 0) -> None:
        await self.reg.write_ok(regs.perf_sel(n), regs.evt_sel(kind, instance))

    async def select_all(self, sels) -> None:
        """``sels[n]`` = (kind, instance) for n = 0 .. len(sels) - 1."""
        for n, (kind, inst) in enumerate(sels):
            await self.select(n, kind, inst)

    async def perf_ctrl(self, snapshot: bool = False, clear: bool = False):
        """One PERF_CTRL write keeping FREEZE; returns its (issue, response) times."""
        v = (regs.PERF_CTRL_FREEZE if self.freeze else 0) | (
            regs.PERF_CTRL_SNAPSHOT if snapshot else 0) | (regs.PERF_CTRL_CLEAR if clear else 0)
        t0 = self.now()
        await self.reg.write_ok(regs.PERF_CTRL, v)
        t = (t0, self.now())
        if clear:
            self.last_clear = t
        if snapshot:
            self.last_snapshot = t
        return t

    async def set_freeze(self, on: bool):
        self.freeze = on
        return await self.perf_ctrl()

    async def clear(self):
        return await self.perf_ctrl(clear=True)

    async def snapshot(self):
        return await self.perf_ctrl(snapshot=True)

    async def read_shadow(self, n: int) -> int:
        lo = await self.reg.read_ok(regs.perf_cnt_lo(n))
        hi = await self.reg.read_ok(regs.perf_cnt_hi(n))
        return hi << 32 | lo

    async def read_counters(self, count: int, snapshot: bool = True):
        """SNAPSHOT (unless told not to), then the shadows of counters 0 .. count - 1."""
        if snapshot:
            await self.snapshot()
        return [await self.read_shadow(n) for n in range(count)]

    async def load(self, n: int, value: int):
        """PERF_CNT_LO then PERF_CNT_HI write: loads counter n and its shadow."""
        await self.reg.write_ok(regs.perf_cnt_lo(n), value & 0xFFFFFFFF)
        t0 = self.now()
        await self.reg.write_ok(regs.perf_cnt_hi(n), value >> 32 & 0xFFFFFFFF)
        return t0, self.now()

    async def read_ovf(self) -> int:
        lo = await self.reg.read_ok(regs.PERF_OVF_LO)
        hi = await self.reg.read_ok(regs.PERF_OVF_HI)
        return hi << 32 | lo

    def cycles_between(self, a, b):
        """(lowest, highest) core cycles between an access acting in window ``a`` and one
        acting in window ``b`` (both (issue, response) in ps)."""
        t = self.clocks.core_period_ps
        return max(0, (b[0] - a[1]) // t - 2), (b[1] - a[0]) // t + 2

    # Job trace ring ---------------------------------------------------------------------------
    async def jtrace_setup(self, base: int, log2size: int, enable: bool = True) -> None:
        if base % 64:
            raise ValueError("the job trace ring is 64-byte aligned")
        await self.reg.write_ok(regs.JTRACE_BASE_LO, base & 0xFFFFFFFF)
        await self.reg.write_ok(regs.JTRACE_BASE_HI, base >> 32 & 0xFFFF)
        await self.reg.write_ok(regs.JTRACE_SIZE, log2size)
        self.mem.allow_write(base, 64 << log2size, "job trace ring")
        self.jtrace_base = base
        self.jtrace_log2 = log2size
        await self.reg.write_ok(regs.JTRACE_CTRL, regs.JTRACE_CTRL_ENABLE if enable else 0)

    async def jtrace_head(self) -> int:
        return await self.reg.read_ok(regs.JTRACE_HEAD)

    def jtrace_record(self, index: int) -> JobTraceRecord:
        """The record at ring index ``index`` (taken modulo the ring size) in host memory."""
        i = index % (1 << self.jtrace_log2)
        return JobTraceRecord.unpack(self.mem.read(self.jtrace_base + 64 * i, 64))

    # Event trace ------------------------------------------------------------------------------
    async def trace_setup(self, trig_kind: int = regs.TRACE_TRIG_NONE, queue: int = 0,
                          job_id: int = 0, post: int = 0) -> None:
        """Program the trigger and the post-trigger count, then ENABLE with ARM."""
        await self.reg.write_ok(regs.TRACE_CTRL, 0)
        await self.reg.write_ok(regs.TRACE_TRIG, trig_kind | queue << regs.TRACE_TRIG_QUEUE_SHIFT)
        await self.reg.write_ok(regs.TRACE_TRIG_ID, job_id)
        await self.reg.write_ok(regs.TRACE_POST, post)
        await self.reg.write_ok(regs.TRACE_CTRL, regs.TRACE_CTRL_ENABLE | regs.TRACE_CTRL_ARM)

    async def trace_stop(self) -> None:
        await self.reg.write_ok(regs.TRACE_CTRL, 0)

    async def trace_status(self) -> TraceStatus:
        return TraceStatus.of(await self.reg.read_ok(regs.TRACE_STATUS))

    async def trace_entry(self, idx: int) -> TraceEntry:
        await self.reg.write_ok(regs.TRACE_RD_IDX, idx)
        lo = await self.reg.read_ok(regs.TRACE_RD_LO)
        hi = await self.reg.read_ok(regs.TRACE_RD_HI)
        return TraceEntry.unpack(hi << 32 | lo)

    async def trace_entries(self, last=None):
        """(status, entries, count): the valid entries, oldest first (WPTR and WRAPPED from
        TRACE_STATUS), or only the newest ``last`` of them; ``count`` is how many the ring
        holds."""
        st = await self.trace_status()
        depth = self.cfg.trace_depth
        if st.wrapped:
            idxs = [(st.wptr + k) % depth for k in range(depth)]
        else:
            idxs = list(range(st.wptr))
        count = len(idxs)
        if last is not None:
            idxs = idxs[-last:]
        return st, [await self.trace_entry(i) for i in idxs], count

    # Halt, step, debug reads ------------------------------------------------------------------
    async def halt(self, mode: int) -> None:
        await self.reg.write_ok(regs.DBG_HALT, mode)

    async def step(self) -> None:
        await self.reg.write_ok(regs.DBG_STEP, 1)

    async def status(self) -> int:
        return await self.reg.read_ok(regs.DBG_STATUS)

    async def wait_halted(self, timeout_cycles: int, fail_check=None) -> int:
        """Poll DBG_STATUS until HALTED; returns the core cycles waited."""
        t0 = self.now()
        t_end = t0 + timeout_cycles * self.clocks.core_period_ps
        while True:
            st = await self.status()
            if st & regs.DBG_STATUS_HALTED:
                return (self.now() - t0) // self.clocks.core_period_ps
            if fail_check is not None:
                fail_check()
            if self.now() > t_end:
                raise AssertionError(f"DBG_STATUS {st:#x}: not HALTED after {timeout_cycles} "
                                     f"core cycles")
            await Timer(64 * self.clocks.core_period_ps, unit="ps")

    async def dbg_read(self, target: int, lane: int, index: int, high: bool = True):
        """One debug read: (rd_err, data); data is None with RD_ERR. DBG_RD_SEL is written
        only when it changes; with ``high`` False only DBG_RD_DATA_LO is read (data of the
        targets whose fields are in bits 31:0)."""
        r = self.reg
        sel = target | lane << regs.DBG_RD_SEL_LANE_SHIFT
        if sel != self.rd_sel:
            await r.write_ok(regs.DBG_RD_SEL, sel)
            self.rd_sel = sel
        await r.write_ok(regs.DBG_RD_ADDR, index)
        await r.write_ok(regs.DBG_RD_CTRL, 1)
        for _ in range(self.RD_POLL_LIMIT):
            st = await r.read_ok(regs.DBG_STATUS)
            if not st & regs.DBG_STATUS_RD_BUSY:
                break
        else:
            raise AssertionError(f"debug read target {target} lane {lane} index {index}: "
                                 f"RD_BUSY after {self.RD_POLL_LIMIT} DBG_STATUS reads")
        if st & regs.DBG_STATUS_RD_ERR:
            return True, None
        lo = await r.read_ok(regs.DBG_RD_DATA_LO)
        if not high:
            return False, lo
        hi = await r.read_ok(regs.DBG_RD_DATA_HI)
        return False, hi << 32 | lo


class AmpJtraceMonitor:
    """Collects the job trace records written to a ring in host memory, in write order.

    A record is complete when all 64 bytes of its ring slot have been written since the slot's
    previous record; ``records`` holds (ring index, time in ps, JobTraceRecord). Writes into
    the ring that do not start a slot's record at its first byte are collected the same way
    (the record's bytes may arrive in more than one burst).
    """

    def __init__(self, mem, base: int, log2size: int):
        self.base = base
        self.size = 1 << log2size
        self.records = []
        self.partial = {}
        mem.write_listeners.append(self._on_write)

    def _on_write(self, b, addr: int, data: bytes, t_ps: int) -> None:
        end = self.base + 64 * self.size
        for i, byte in enumerate(data):
            a = addr + i
            if not self.base <= a < end:
                continue
            slot = (a - self.base) // 64
            buf, mask = self.partial.get(slot, (bytearray(64), 0))
            off = (a - self.base) % 64
            buf[off] = byte
            mask |= 1 << off
            if mask == (1 << 64) - 1:
                self.records.append((slot, t_ps, JobTraceRecord.unpack(bytes(buf))))
                self.partial.pop(slot, None)
            else:
                self.partial[slot] = (buf, mask)
