"""Scoreboard: completion records and MSI writes against the reference model."""

import logging

from ampmodel.codes import Opcode
from ampmodel.completion import is_aborted
from ampmodel.decompress import ContextStore
from ampmodel.job import expected_result
from cocotb.utils import get_sim_time
from pyuvm import uvm_component

from .job_entry import AmpJobEntry


class AmpScoreboard(uvm_component):
    """Predicts each posted job with ``ampmodel.job.expected_result`` and checks the design.

    Per record: it is the oldest pending job of its queue (per-queue order); ``queue``,
    ``job_id``, ``desc_index``, ``done`` and the reserved fields; ``status``, ``err``,
    ``err_bit_offset``, byte counts and ``checksum`` against the model (fields the model leaves
    open are not compared); ``start_cycle <= end_cycle``, and ``end_cycle`` non-decreasing
    within the queue; AWQOS F on the record's bursts. Port-level order on the AXI bus (the
    property of the queue manager's bound order checker, seen from outside): per queue, the
    first AW of a record comes after the last AW of the previous record of the queue (ring
    order, which the capture order and ``desc_index`` also give), and every write burst into
    the job's destination whose AW came before the record's first AW had its B response before
    it (a job's record follows all its data B responses; bursts issued later are not checked).
    Per MSI: it belongs to the oldest
    completed job of the queue whose descriptor has ``flag_irq`` with the queue's MSI enabled,
    its AW (AWQOS F) follows the record's last B handshake, it stores exactly the 4 bytes of
    ``MSI_DATA`` at ``MSI_ADDR``. At the end: no job without a record, no MSI missing, no error.

    Jobs named by ``allow_abort`` (jobs of a queue being aborted) are checked with the model's
    abort rule (``JobResult.abort_mismatches``): their record is the predicted one or an ABORTED
    one; every other check above still applies. ABORTED records are listed in ``aborted``.
    """

    PRIORITY_QOS = 0xF  # AWQOS of record and MSI writes (integration guide)

    def build_phase(self):
        self.log = logging.getLogger("cocotb.amp.sb")
        self.queues = {}
        self.errors = []
        self.mem = None
        self.model_cfg = None
        self.records = 0
        self.msis = 0
        self.lost_to_reset = 0
        self.record_listeners = []
        self.streams = ContextStore()  # context records of stateful decompress streams
        self.may_abort = set()  # id() of the entries that may get an ABORTED record
        self.aborted = []  # entries whose record is ABORTED

    def bind(self, mem, model_cfg) -> None:
        self.mem = mem
        self.model_cfg = model_cfg

    def error(self, msg: str) -> None:
        t = int(get_sim_time("ns"))
        self.log.error("%d ns: %s", t, msg)
        self.errors.append(f"{t} ns: {msg}")

    # Expectations -----------------------------------------------------------------------------
    def add_queue(self, qs) -> None:
        self.queues[qs.q] = qs

    def expect(self, qs, desc, slot: int, monitor) -> AmpJobEntry:
        exp = expected_result(desc, self.mem.read, self.model_cfg, streams=self.streams)
        msi = bool(desc.flag_irq) and qs.msi_enable
        e = AmpJobEntry(q=qs.q, slot=slot, desc=desc, expected=exp, msi_expected=msi,
                        seq=qs.posted)
        qs.pending.append(e)
        monitor.watch(e)
        return e

    def allow_abort(self, entries) -> None:
        """These jobs may be cancelled by a queue abort: accept an ABORTED record for them."""
        for e in entries:
            self.may_abort.add(id(e))

    def pending_count(self, q=None) -> int:
        qs = self.queues.values() if q is None else [self.queues[q]]
        return sum(len(s.pending) + len(s.msi_due) for s in qs)

    def reset(self) -> None:
        """Jobs in flight at a reset are lost; forget them."""
        for qs in self.queues.values():
            self.lost_to_reset += len(qs.pending)
        self.queues.clear()

    # Observations -----------------------------------------------------------------------------
    def record_captured(self, e: AmpJobEntry, rec, t_ps: int) -> None:
        self.records += 1
        qs = self.queues.get(e.q)
        where = f"queue {e.q} slot {e.slot} job_id {e.desc.job_id:#x}"
        if qs is None or e not in qs.pending:
            self.error(f"record of {where} captured but the job is not pending")
            return
        if qs.pending[0] is not e:
            head = qs.pending[0]
            self.error(f"record of {where} written before the older job at slot {head.slot} "
                       f"(per-queue order)")
        qs.pending.remove(e)
        e.record = rec
        e.t_record_ps = t_ps
        if id(e) in self.may_abort:
            errs = e.expected.abort_mismatches(rec)
            if is_aborted(rec):
                self.aborted.append(e)
        else:
            errs = e.expected.mismatches(rec)
        if rec.queue != e.q:
            errs.append(f"queue: expected {e.q}, got {rec.queue}")
        if rec.job_id != e.desc.job_id:
            errs.append(f"job_id: expected {e.desc.job_id:#x}, got {rec.job_id:#x}")
        if rec.desc_index != e.slot:
            errs.append(f"desc_index: expected {e.slot}, got {rec.desc_index}")
        if not rec.reserved_zero():
            errs.append(f"done/reserved: done={rec.done} rsvd_hdr={rec.rsvd_hdr:#x} "
                        f"rsvd_22={rec.rsvd_22:#x} rsvd_hi={rec.rsvd_hi:#x}")
        if any(b.qos != self.PRIORITY_QOS for b in e.record_bursts):
            errs.append(f"AWQOS {[b.qos for b in e.record_bursts]} of the record bursts, "
                        f"expected {self.PRIORITY_QOS:#x}")
        if rec.start_cycle > rec.end_cycle:
            errs.append(f"start_cycle {rec.start_cycle} after end_cycle {rec.end_cycle}")
        if qs.done and qs.done[-1].record.end_cycle > rec.end_cycle:
            errs.append(f"end_cycle {rec.end_cycle} before the previous record's "
                        f"{qs.done[-1].record.end_cycle}")
        errs += self.port_order(qs, e)
        for m in errs:
            self.error(f"record of {where}: {m}")
        qs.done.append(e)
        if e.msi_expected:
            qs.msi_due.append(e)
        for f in self.record_listeners:
            f(e)

    def port_order(self, qs, e: AmpJobEntry):
        """Record order and record-after-data on the AXI bus (see the class docstring)."""
        errs = []
        aw = min(b.t_addr for b in e.record_bursts)
        if qs.done and qs.done[-1].record_bursts:
            prev = qs.done[-1]
            prev_aw = max(b.t_addr for b in prev.record_bursts)
            if aw <= prev_aw:
                errs.append(f"record AW at {aw} ps not after the last AW ({prev_aw} ps) of the "
                            f"previous record of the queue (slot {prev.slot})")
        d = e.desc
        if d.opcode in (Opcode.COMPRESS, Opcode.DECOMPRESS) and d.dst_cap and self.mem:
            for b in self.mem.writes_in(d.dst_addr, d.dst_addr + d.dst_cap):
                if b in e.record_bursts or b.t_addr >= aw:
                    continue
                if b.t_resp is None or b.t_resp >= aw:
                    errs.append(f"record AW at {aw} ps before the B response "
                                f"({b.t_resp} ps) of the destination write at {b.addr:#x} "
                                f"(AW {b.t_addr} ps)")
                    break
        return errs

    def msi_seen(self, q: int, b, got: dict) -> None:
        self.msis += 1
        qs = self.queues.get(q)
        if qs is None or not qs.msi_due:
            self.error(f"MSI write to queue {q}'s MSI address with no MSI due")
            return
        e = qs.msi_due.popleft()
        e.msi_burst = b
        e.t_msi_ps = b.t_addr
        where = f"MSI of queue {q} slot {e.slot} job_id {e.desc.job_id:#x}"
        durable = e.record_durable_ps()
        if durable is None or b.t_addr <= durable:
            self.error(f"{where}: AW at {b.t_addr} ps is not after the record's B response "
                       f"({durable} ps)")
        if b.qos != self.PRIORITY_QOS:
            self.error(f"{where}: AWQOS {b.qos:#x}, expected {self.PRIORITY_QOS:#x}")
        want = qs.msi_data.to_bytes(4, "little")
        have = bytes(got[i] for i in range(4)) if sorted(got) == [0, 1, 2, 3] else None
        if have != want:
            self.error(f"{where}: stored bytes {got} at {qs.msi_addr:#x}, expected {want.hex()}")

    # End of test ------------------------------------------------------------------------------
    def final_errors(self):
        errs = list(self.errors)
        for qs in self.queues.values():
            for e in qs.pending:
                errs.append(f"queue {qs.q} slot {e.slot} job_id {e.desc.job_id:#x}: no record")
            for e in qs.msi_due:
                errs.append(f"queue {qs.q} slot {e.slot} job_id {e.desc.job_id:#x}: no MSI")
        return errs

    def report_phase(self):
        self.log.info("scoreboard: %d records, %d MSI writes, %d jobs lost to resets",
                      self.records, self.msis, self.lost_to_reset)
