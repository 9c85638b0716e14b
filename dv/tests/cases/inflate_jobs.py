"""Decompress job helpers of the top-level tests, on top of ``compress_jobs.JobFactory``.

``decompress_in_place`` makes a decompress job whose source is a finished compress job's
destination buffer, as the engine wrote it, so that a round trip needs no copy made by the
testbench. ``snapshot`` and ``compare_runs`` compare what two runs of the same jobs produced
(record fields other than the cycle stamps and job identity, and the destination bytes).
"""

from compress_jobs import JobCase
from ampmodel import Descriptor
from ampmodel.codes import Opcode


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
