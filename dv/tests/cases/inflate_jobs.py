"""Decompress job helpers of the top-level tests, on top of ``compress_jobs.JobFactory``.

``decompress_in_place`` makes a decompress job whose source is a finished compress job's
destination buffer, as the engine wrote it, so that a round trip needs no copy made by the
testbench. ``snapshot`` and ``compare_runs`` compare what two runs of the same jobs produced
(record fields other than the cycle stamps and job identity, and the destination bytes).
``dynamic_cut`` picks a first job's end inside a dynamic block's code lengths or Huffman data
from the model's parse, and checks the model's record for it.
"""

from compress_jobs import JobCase
from ampmodel import Descriptor
from ampmodel.codes import Opcode, Status
from ampmodel.inflate_ctx import (
    DYN_LENS,
    FIELD_SPANS,
    FLAG_DYNAMIC,
    HEADER_BYTES,
    HUFF,
    PHASE_NAMES,
    record_fields,
)
from ampmodel.inflate_stream import inflate_job, parse


def decompress_in_place(jobs, qs, comp: JobCase, dst_offset: int = 0, cap=None,
                        name: str = "") -> JobCase:
    """Decompress of ``comp``'s output: source = its destination, ``bytes_produced`` long;
    the expected plain bytes are ``comp``'s input."""
    rec = comp.entry.record
    if rec is None or comp.desc.opcode != Opcode.COMPRESS:
        raise ValueError(f"{comp.name}: not a finished compress job")
    n = rec.bytes_produced
    plain = comp.data
    if cap is None:
        cap = len(plain) + 256
    case = JobCase(name or f"{comp.name}/inflate", jobs.mem.read(comp.dst, n), cap=cap,
                   plain=plain)
    case.src = comp.dst
    jobs.mem.allow_read(case.src, max(n, 1), "round-trip source")
    case.dst = jobs._destination(cap, 64, dst_offset, True)
    case.desc = Descriptor.decompress(
        src_addr=case.src, src_len=n, dst_addr=case.dst, dst_cap=cap,
        cmpl_addr=jobs.drv.next_cmpl(qs), fmt=comp.desc.fmt, job_id=jobs.drv.next_job_id(),
        flag_irq=1)
    return case


RECORD_FIELDS = ("status", "err", "err_bit_offset", "bytes_consumed", "bytes_produced",
                 "checksum")


def snapshot(jobs, case: JobCase):
    """(record fields, the bytes_produced destination bytes) of a finished job (the guard
    pattern past them depends on the buffer's address and is checked by ``JobFactory``)."""
    rec = case.entry.record
    fields = tuple(int(getattr(rec, f)) for f in RECORD_FIELDS)
    return fields, jobs.mem.read(case.dst, min(rec.bytes_produced, case.cap))


def compare_runs(ref, other, names):
    """Differences between two lists of snapshots of the same jobs."""
    out = []
    for name, a, b in zip(names, ref, other):
        if a[0] != b[0]:
            out.append(f"{name}: record fields {dict(zip(RECORD_FIELDS, b[0]))} differ from the "
                       f"first run's {dict(zip(RECORD_FIELDS, a[0]))}")
        if a[1] != b[1]:
            i = next((k for k in range(min(len(a[1]), len(b[1]))) if a[1][k] != b[1][k]),
                     min(len(a[1]), len(b[1])))
            out.append(f"{name}: destination byte {i} differs from the first run's")
    return out


def output_span(mem, case: JobCase):
    """(first AW, last W beat) in ps of the write bursts into the job's destination, or None
    when nothing was written: the span in which the job's output was being produced."""
    writes = mem.writes_in(case.dst, case.dst + max(case.cap, 1))
    if not writes:
        return None
    return (min(b.t_addr for b in writes),
            max(b.t_data if b.t_data is not None else b.t_addr for b in writes))


def max_concurrent(spans) -> int:
    """Largest number of (start, end) spans that cover one instant."""
    edges = []
    for s in spans:
        if s is not None:
            edges.append((s[0], 1))
            edges.append((s[1], -1))
    edges.sort(key=lambda e: (e[0], e[1]))
    best = cur = 0
    for _, step in edges:
        cur += step
        best = max(best, cur)
    return best


def wait_cycles(cases, per_byte: int = 4, base: int = 20_000) -> int:
    """Time-out for a batch of jobs: ``base`` core cycles plus ``per_byte`` per source and
    expected output byte (posted jobs: the model's output length), far above any throughput
    the design aims at, so that a hang fails in minutes rather than at the cycle budget."""
    n = 0
    for c in cases:
        out = len(c.plain) if c.plain is not None else 0
        if c.entry is not None and c.entry.expected.bytes_produced is not None:
            out = max(out, c.entry.expected.bytes_produced)
        n += len(c.data) + out
    return base + per_byte * n


# ------------------------------------------------------------------------------------------------
# Stateful streams (decompression semantics page, stateful jobs; formats page, context record)
# ------------------------------------------------------------------------------------------------
CTX_BYTES = 33280  # context record size software allocates
CTX_HEADER = HEADER_BYTES  # the record's header; the history follows it
# offset and size of code_len in the context record (formats page), from the model's layout
CODE_LEN = next((off, n) for f, off, n in FIELD_SPANS if f == "code_len")
# The model's parse names of the fields of a dynamic block's phases
PHASE_FIELDS = {DYN_LENS: ("cl_sym",), HUFF: ("literal", "length", "dist")}


def dynamic_cut(stream: bytes, fmt, phase: int, frac: float, name: str):
    """(cut, record): a byte cut just past the start of the field at fraction ``frac`` of the
    fields of ``phase`` (DYN_LENS or HUFF) in the stream's one dynamic block, and the model's
    record for a first job (``flag_first``, not ``flag_last``) that ends at the cut, checked to
    be in that phase of a dynamic block with code lengths read (stimulus checks)."""
    if not 0.0 < frac < 1.0:
        raise ValueError(f"{name}: fraction {frac} is not inside the phase's fields")
    f = parse(stream, fmt)
    names = [n for n, _, _ in f]
    assert names.count("block_header") == 1 and names.count("HLIT_HDIST_HCLEN") == 1, (
        f"{name}: not one dynamic block")
    spans = [a for n, a, _ in f if n in PHASE_FIELDS[phase]]
    assert len(spans) >= 4, f"{name}: {len(spans)} fields of phase {PHASE_NAMES[phase]}"
    cut = spans[int(len(spans) * frac)] // 8 + 1
    r, rec = inflate_job(stream[:cut], fmt, first=True, last=False)
    assert r.status == Status.OK and rec is not None, f"{name}: the model saves no record"
    fl = record_fields(rec)
    assert fl["phase"] == phase and fl["flags"] & FLAG_DYNAMIC, (
        f"{name}: cut {cut} gives phase {PHASE_NAMES[fl['phase']]}, flags {fl['flags']:#x}, "
        f"not {PHASE_NAMES[phase]} of a dynamic block")
    assert any(rec[CODE_LEN[0]:CODE_LEN[0] + CODE_LEN[1]]), (
        f"{name}: cut {cut}: the model's record holds no code length")
    return cut, rec


class StatefulStream:
    """One stream split into stateful decompress jobs of one queue at the byte positions
    ``cuts``, with its context record buffer (guard pattern around it, open to reads and
    writes of the lane)."""

    def __init__(self, jobs, qs, stream: bytes, fmt, cuts, plain=None, name="stream",
                 cap=None, ctx_offset=0, dst_offset=0, src_offset=0, flags=None):
        from compress_jobs import guard_pattern
        self.jobs = jobs
        self.qs = qs
        self.stream = bytes(stream)
        self.fmt = fmt
        self.plain = plain
        self.name = name
        self.bounds = [0] + sorted(cuts) + [len(stream)]
        n = len(self.bounds) - 1
        self.ctx = jobs.map.alloc(CTX_BYTES + 2 * GUARD_CTX, align=64, offset=ctx_offset)
        self.ctx += GUARD_CTX
        jobs.mem.write(self.ctx - GUARD_CTX, guard_pattern(self.ctx - GUARD_CTX,
                                                           CTX_BYTES + 2 * GUARD_CTX))
        jobs.mem.allow_read(self.ctx, CTX_BYTES, f"{name} context record")
        jobs.mem.allow_write(self.ctx, CTX_BYTES, f"{name} context record")
        if cap is None:
            cap = (len(plain) if plain is not None else 8 * len(stream)) + 256
        self.cases = []
        for k in range(n):
            first, last = (int(k == 0), int(k == n - 1)) if flags is None else flags[k]
            piece = self.stream[self.bounds[k]:self.bounds[k + 1]]
            c = jobs.decompress(qs, piece, fmt, cap=cap, name=f"{name}/job{k}",
                                src_offset=(src_offset + 13 * k) % 64,
                                dst_offset=(dst_offset + 7 * k) % 64,
                                first=first, last=last, ctx_addr=self.ctx)
            c.stream = self
            self.cases.append(c)

    def outputs(self):
        """The destination bytes of every job, concatenated in job order."""
        out = b""
        for c in self.cases:
            out += self.jobs.mem.read(c.dst, c.entry.record.bytes_produced)
        return out


GUARD_CTX = 64  # guard bytes on each side of a context record buffer


class ContextMonitor:
    """Checks, as each record of a stream's job is captured: the context record in memory is the
    model's (``expected.ctx_record``, field by field), nothing is written past it or outside the
    buffer, its writes are durable (B) before the completion record's first AW, a job that
    saves nothing writes no context byte, a continuing job reads the record (only the bytes of
    its header and history) and a first job reads none; and the queue manager's rule: the first
    read of a continuing job (context or source) comes after every earlier job of its queue
    has its record durable and its MSI issued."""

    def __init__(self, test):
        self.t = test
        self.mem = test.env.mem
        self.sb = test.env.sb
        self.problems = []
        self.checked = 0
        self.restores = 0
        self.saves = 0
        self._prev_rec = {}  # ctx_addr -> time of the stream's previous record
        self._prev_len = {}  # ctx_addr -> length of the record in memory
        self.sb.record_listeners.append(self.on_record)

    def problem(self, msg):
        self.t.log.error("%s", msg)
        self.problems.append(msg)

    def on_record(self, e):
        from ampmodel.inflate_ctx import record_diff
        from compress_jobs import guard_pattern
        d = e.desc
        exp = e.expected
        if d.opcode != 2 or (d.flag_first and d.flag_last):
            return
        self.checked += 1
        ctx = d.ctx_addr
        name = f"job {d.job_id:#x} (q{e.q} slot {e.slot})"
        t_rec = min(b.t_addr for b in e.record_bursts)
        since = self._prev_rec.get(ctx, 0)
        lo, hi = ctx - GUARD_CTX, ctx + CTX_BYTES + GUARD_CTX
        writes = [b for b in self.mem.writes_in(lo, hi, since) if b.t_addr < t_rec]
        reads = [b for b in self.mem.reads_in(lo, hi, since) if b.t_addr < t_rec]
        rec = getattr(exp, "ctx_record", None)
        ok = e.record.status == 0
        if rec is not None and ok:
            self.saves += 1
            got = self.mem.read(ctx, len(rec))
            diff = record_diff(rec, got)
            if diff:
                self.problem(f"{name}: context record: {diff}")
            rest = CTX_BYTES + GUARD_CTX - len(rec)
            if self.mem.read(ctx + len(rec), rest) != guard_pattern(ctx + len(rec), rest):
                self.problem(f"{name}: bytes written past the {len(rec)}-byte context record")
            if not writes:
                self.problem(f"{name}: no write of the context record")
            for b in writes:
                if b.t_resp is None or b.t_resp >= t_rec:
                    self.problem(f"{name}: context write (AW at {b.t_addr} ps) not durable "
                                 f"before the completion record's AW at {t_rec} ps")
                    break
            self._prev_len[ctx] = len(rec)
        elif writes:
            self.problem(f"{name}: {len(writes)} context write burst(s) by a job that saves "
                         f"no record (status {e.record.status:#x})")
        if self.mem.read(lo, GUARD_CTX) != guard_pattern(lo, GUARD_CTX):
            self.problem(f"{name}: bytes written before the context record buffer")
        if not d.flag_first:
            self.restores += 1
            if not reads:
                self.problem(f"{name}: continuing job read no context record")
            n = CTX_HEADER + self._expected_history(ctx)
            for b in reads:
                if b.start < ctx - ctx % b.size or b.end > -(-(ctx + n) // b.size) * b.size:
                    self.problem(f"{name}: context read {b.start:#x}..{b.end:#x} outside the "
                                 f"record's {n} bytes at {ctx:#x}")
                    break
            # Queue order (queue manager page, stateful streams): every earlier job of the
            # queue is retired, its record durable (B) and its MSI issued, before this job
            # starts (its first read of the context or of its source).
            qs = self.sb.queues.get(e.q)
            earlier = [p for p in (qs.done if qs else []) if p.seq < e.seq and p.record_bursts]
            if earlier:
                bound = max(max([p.record_durable_ps() or 0] +
                                ([p.t_msi_ps] if p.msi_expected and p.t_msi_ps else []))
                            for p in earlier)
                src = [b for b in self.mem.reads_in(d.src_addr, d.src_addr + max(d.src_len, 1))
                       if b.t_addr < t_rec]
                starts = [b.t_addr for b in reads + src if b.t_addr >= since]
                if starts and min(starts) <= bound:
                    self.problem(f"{name}: continuing job started (read at {min(starts)} ps) "
                                 f"before an earlier job of its queue completed (record at "
                                 f"{bound} ps)")
        elif reads:
            self.problem(f"{name}: a first job read the context record buffer")
        self._prev_rec[ctx] = max(b.t_addr for b in e.record_bursts)

    def _expected_history(self, ctx):
        n = self._prev_len.get(ctx)
        return (n - CTX_HEADER) if n is not None else 0

    def check(self):
        for p in self.problems[:10]:
            self.t.log.error("%s", p)
        assert not self.problems, (f"{len(self.problems)} context problem(s); first: "
                                   f"{self.problems[0]}")
