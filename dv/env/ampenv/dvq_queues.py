"""Queue QoS, drain and abort helpers of the top-level tests (register map: QCTRL, QSTATUS,
"Queue QoS", "Drain", "Abort").

``qctrl_value`` builds QCTRL from the software state of a queue (``AmpQueue``: enable, MSI
enable, class, weight, drain); ``write_qctrl`` writes it, optionally with ABORT. Descriptor
fetches are read back from the host memory's burst log: ``ring_reads`` gives the read bursts of
a queue's ring and ``fetched_slots`` the ring slots they cover. ``check_dest`` checks a job's
destination when its record may be ABORTED.
"""

import zlib

from ampmodel.codes import Opcode, Status
from ampmodel.completion import is_aborted
from cocotb.utils import get_sim_time

from . import regs

# QCTRL and QSTATUS fields of the register map (the register agent's constants).
QCTRL_CLASS = regs.QCTRL_CLASS
QCTRL_WEIGHT_SHIFT = regs.QCTRL_WEIGHT_SHIFT
QCTRL_WEIGHT_MASK = regs.QCTRL_WEIGHT_MASK
QCTRL_DRAIN = regs.QCTRL_DRAIN
QCTRL_ABORT = regs.QCTRL_ABORT
QCTRL_RW_MASK = regs.QCTRL_RW_NO_ABORT  # every QCTRL bit that reads back as written
QSTATUS_DRAINED = regs.QSTATUS_DRAINED

WBITS = {0: -15, 1: 15, 2: 31}


def now_ps() -> int:
    return int(get_sim_time("ps"))


def qctrl_value(qs, abort: bool = False) -> int:
    v = regs.QCTRL_ENABLE if qs.enable else 0
    v |= regs.QCTRL_MSI_ENABLE if qs.msi_enable else 0
    v |= QCTRL_CLASS if qs.qclass else 0
    v |= (qs.weight & 0xF) << QCTRL_WEIGHT_SHIFT
    v |= QCTRL_DRAIN if qs.drain else 0
    v |= QCTRL_ABORT if abort else 0
    return v


async def write_qctrl(reg, qs, abort: bool = False) -> int:
    """Write QCTRL from the queue's state; returns the time (ps) the write's response came."""
    await reg.write_ok(regs.qreg(qs.q, regs.QCTRL), qctrl_value(qs, abort))
    return now_ps()


async def set_qos(reg, qs, qclass: int, weight: int) -> None:
    qs.qclass = qclass
    qs.weight = weight
    await write_qctrl(reg, qs)
    v = await reg.read_ok(regs.qreg(qs.q, regs.QCTRL))
    assert v & QCTRL_RW_MASK == qctrl_value(qs), (
        f"queue {qs.q}: QCTRL reads {v:#x} after writing {qctrl_value(qs):#x} (CLASS, WEIGHT)")


def ring_reads(mem, qs, since_ps: int = 0, until_ps=None):
    """Read bursts of the queue's ring with AR handshake in [since_ps, until_ps)."""
    out = mem.reads_in(qs.ring_base, qs.ring_base + 64 * qs.size, since_ps=since_ps)
    if until_ps is not None:
        out = [b for b in out if b.t_addr < until_ps]
    return out


def burst_slots(qs, b):
    """Ring slots whose 64-byte descriptor a read burst covers (in part or whole)."""
    lo = max(b.start, qs.ring_base)
    hi = min(b.end, qs.ring_base + 64 * qs.size)
    return list(range((lo - qs.ring_base) // 64, (hi - qs.ring_base + 63) // 64))


def fetched_slots(mem, qs, since_ps: int = 0, until_ps=None):
    """Ring slots read since ``since_ps`` (a set)."""
    out = set()
    for b in ring_reads(mem, qs, since_ps, until_ps):
        out.update(burst_slots(qs, b))
    return out


def check_dest(jobs, case):
    """Destination problems of a job whose record may be ABORTED.

    A normal record: the usual checks (model bytes, guard, zlib). An ABORTED one: its bytes are
    not defined, but nothing is written past the capacity (guard pattern) — the host memory's
    write policy reports writes outside the destination.
    """
    from compress_jobs import GUARD, guard_byte, guard_pattern
    rec = case.entry.record
    if rec is None:
        return [f"{case.name}: no record"]
    if not is_aborted(rec):
        return jobs.check(case)
    rest = jobs.mem.read(case.dst + case.cap, GUARD)
    if rest != guard_pattern(case.dst + case.cap, GUARD):
        i = next(k for k, b in enumerate(rest) if b != guard_byte(case.dst + case.cap + k))
        return [f"{case.name}: aborted job wrote past its capacity (guard byte {i})"]
    return []


def zlib_ok(jobs, case):
    """Python's zlib inflates a successful compress job's output to its source."""
    rec = case.entry.record
    d = case.desc
    if d.opcode != Opcode.COMPRESS or rec is None or rec.status != Status.OK:
        return True
    try:
        return zlib.decompress(jobs.mem.read(case.dst, rec.bytes_produced),
                               WBITS[int(d.fmt)]) == case.data
    except zlib.error:
        return False
