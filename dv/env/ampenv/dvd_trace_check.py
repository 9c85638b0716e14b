"""Checks of captured event trace entries against the jobs a test posted (register map, "Event
trace"; formats page, "Event trace entry (64 bits)").

``check_entries(entries, jobs, cfg)`` walks the entries oldest first. A ``JOB_CACHED`` entry
binds its tag to the posted job whose job_id has the entry's info (job_id bits 13:0) and whose
queue is the entry's qid; every later entry with that tag belongs to the job until its
``RECORD``. Per entry: a known job's queue; JOB_DISPATCH info = opcode; LANE_START / LANE_DONE
unit a compression lane below NUM_CLANES or an inflate lane 4 + l below 4 + NUM_ILANES, with
the unit field 0 on the other types; JOB_DONE and RECORD info = the record's status; types of
one job in the order CACHED, DISPATCH, lane events, JOB_DONE, RECORD; cycle stamps
non-decreasing (modulo 2^32); no LOST bit (the tests keep the event rate low). Per job seen
from its JOB_CACHED to its RECORD: one JOB_DISPATCH for compress and decompress jobs that
run, as many LANE_START and LANE_DONE as the model's segments (one for decompress), none for
NOPs and invalid descriptors. RECORD entries of one queue come in its ring order.
"""

from ampmodel.codes import Opcode, Status

from . import regs

R = regs
ILANE_UNIT0 = 4


def check_entries(entries, jobs, cfg, expect_complete=False):
    """Problems found; ``jobs`` are the scoreboard entries of the posted jobs.

    With ``expect_complete`` every job must appear from JOB_CACHED to RECORD.
    """
    out = []
    by_id = {}
    for e in jobs:
        by_id.setdefault(e.desc.job_id & 0x3FFF, []).append(e)
    cur = {}  # tag -> [job entry, list of types]
    done = []  # (job entry, types) of jobs seen from CACHED to RECORD
    rec_order = {}
    last_cycle = None
    for k, t in enumerate(entries):
        where = f"entry {k} ({R.TEV_NAMES.get(t.type, t.type)} q{t.qid} tag {t.tag})"
        if t.lost:
            out.append(f"{where}: LOST set")
        if last_cycle is not None and (t.cycle - last_cycle) % (1 << 32) > (1 << 31):
            out.append(f"{where}: cycle {t.cycle} before the previous entry's {last_cycle}")
        last_cycle = t.cycle
        if t.type not in R.TEV_NAMES:
            out.append(f"{where}: unknown type")
            continue
        if t.type in (R.TEV_LANE_START, R.TEV_LANE_DONE):
            ok = t.unit < cfg.num_clanes or ILANE_UNIT0 <= t.unit < ILANE_UNIT0 + cfg.num_ilanes
            if not ok:
                out.append(f"{where}: unit {t.unit} is no lane")
        elif t.unit:
            out.append(f"{where}: unit {t.unit}, expected 0")
        if t.type == R.TEV_JOB_CACHED:
            cands = [e for e in by_id.get(t.info, []) if e.q == t.qid]
            if not cands:
                out.append(f"{where}: info {t.info:#x} is no posted job of queue {t.qid}")
                cur.pop(t.tag, None)
                continue
            if t.tag in cur:
                out.append(f"{where}: tag {t.tag} cached again before its RECORD")
            cur[t.tag] = [cands[0], [t.type], []]
            continue
        job = cur.get(t.tag)
        if job is None:
            continue  # the job's JOB_CACHED is before the captured entries
        e, types, units = job
        if t.qid != e.q:
            out.append(f"{where}: qid {t.qid}, job {e.desc.job_id:#x} is of queue {e.q}")
        if t.type < types[-1] and not (t.type == R.TEV_LANE_START
                                       and types[-1] == R.TEV_LANE_DONE):
            out.append(f"{where}: after {R.TEV_NAMES[types[-1]]} of the same job")
        types.append(t.type)
        if t.type in (R.TEV_LANE_START, R.TEV_LANE_DONE):
            units.append((t.type, t.unit))
        if t.type == R.TEV_JOB_DISPATCH and t.info != int(e.desc.opcode):
            out.append(f"{where}: info {t.info}, opcode {int(e.desc.opcode)}")
        if t.type in (R.TEV_JOB_DONE, R.TEV_RECORD):
            st = e.record.status if e.record is not None else None
            if st is not None and t.info & 0xFF != int(st):
                out.append(f"{where}: status {t.info & 0xFF}, record {int(st)}")
        if t.type == R.TEV_RECORD:
            rec_order.setdefault(e.q, []).append(e.seq)
            done.append((e, types, units))
            del cur[t.tag]
    for e, types, units in done:
        where = f"job {e.desc.job_id:#x} (q{e.q})"
        op = e.desc.opcode
        valid = e.record is not None and e.record.status != Status.INVALID_DESC
        n_disp = types.count(R.TEV_JOB_DISPATCH)
        starts = [u for ty, u in units if ty == R.TEV_LANE_START]
        ends = [u for ty, u in units if ty == R.TEV_LANE_DONE]
        runs = op in (Opcode.COMPRESS, Opcode.DECOMPRESS) and valid
        if types.count(R.TEV_JOB_DONE) != (1 if runs else 0):
            out.append(f"{where}: {types.count(R.TEV_JOB_DONE)} JOB_DONE entries")
        if runs:
            nseg = len(e.expected.detail.segments) if op == Opcode.COMPRESS else 1
            if n_disp != 1:
                out.append(f"{where}: {n_disp} JOB_DISPATCH entries")
            if len(starts) != nseg or sorted(starts) != sorted(ends):
                out.append(f"{where}: LANE_START units {starts}, LANE_DONE units {ends}, "
                           f"{nseg} segments")
            want_ilane = op == Opcode.DECOMPRESS
            if any((u >= ILANE_UNIT0) != want_ilane for u in starts):
                out.append(f"{where}: lane units {starts} of the wrong kind")
        else:
            if starts or ends or n_disp > 1:
                out.append(f"{where}: dispatch {n_disp}, lane units {starts}/{ends} for a job "
                           f"that runs on no lane")
    for q, seqs in rec_order.items():
        if seqs != sorted(seqs):
            out.append(f"queue {q}: RECORD entries out of ring order: {seqs}")
    if expect_complete:
        seen = {id(e) for e, _, _ in done}
        for e in jobs:
            if id(e) not in seen:
                out.append(f"job {e.desc.job_id:#x} (q{e.q}): not traced from JOB_CACHED to "
                           f"RECORD")
    return out
