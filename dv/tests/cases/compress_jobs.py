"""Compress and decompress job cases for the top-level tests (dv/tests/top/tb_compress_*.py).

Builds a job's buffers in the host memory model (source, optional gather list, destination with
a guard pattern), opens the memory access policy for exactly the bytes the job may touch, makes
the descriptor, and after the record checks the destination: the bytes the model predicts, the
guard pattern untouched past them, and, for a successful compress, that Python's zlib inflates
the output to the source (the independent implementation).

A compress job that the split rule cuts into segments may read its own destination back (the
compaction path moves provisionally placed output through the read DMA), so the destination of
such a job is readable as well as writable. ``model_result`` predicts a compress job from its
bytes and fields alone (the model's ``expected_result`` on a descriptor over those bytes), for
capacities and for figures.
"""

import zlib
from dataclasses import dataclass, field
from typing import List, Optional

from ampmodel import Descriptor
from ampmodel.codes import Fmt, Huff, Level, Opcode, Status
from ampmodel.gather import pack_gather_list
from ampmodel.job import JobResult, expected_result
from ampenv.deflate_blocks import deflate_blocks
from compress_split import segment_count

GUARD = 64  # bytes of guard pattern after the destination capacity
WBITS = {Fmt.RAW: -15, Fmt.ZLIB: 15, Fmt.GZIP: 31}


def guard_byte(addr: int) -> int:
    return (addr * 0x9D + 0x3B) & 0xFF


def guard_pattern(addr: int, n: int) -> bytes:
    return bytes(guard_byte(addr + i) for i in range(n))


@dataclass
class JobCase:
    name: str
    data: bytes  # uncompressed source (compress) or compressed source (decompress)
    desc: Descriptor = None
    dst: int = 0
    cap: int = 0
    src: int = 0
    entry: object = None  # the scoreboard's job entry, once posted
    gather: Optional[List[tuple]] = None
    plain: Optional[bytes] = None  # decompress: the expected plain bytes, when known
    checks: List[str] = field(default_factory=list)


def model_result(cfg, data: bytes, fmt=Fmt.RAW, level=Level.FAST, huff=Huff.FIXED, lanes=1,
                 prime=0, cap=None) -> JobResult:
    """The model's prediction of a compress job over ``data`` (a plain source at address 0)."""
    data = bytes(data)
    desc = Descriptor.compress(src_addr=0, src_len=len(data), dst_addr=1 << 40,
                               dst_cap=(1 << 31) if cap is None else cap, cmpl_addr=1 << 41,
                               fmt=fmt, level=level, huff=huff, lanes=lanes, prime=prime)

    def read_mem(addr, n):
        return data[addr:addr + n]

    return expected_result(desc, read_mem, cfg)


def output_btypes(out: bytes, fmt) -> List[int]:
    """BTYPE of every block of a compressed stream, read by the independent block walker."""
    return [b.btype for b in deflate_blocks(out, int(fmt))]


class JobFactory:
    """Makes jobs of one test; ``check(case)`` after the job's record returns problems."""

    def __init__(self, test):
        self.t = test
        self.env = test.env
        self.mem = test.env.mem
        self.map = test.env.map
        self.drv = test.env.drv

    def _source(self, data: bytes, align: int, offset: int, readable: bool):
        src = self.map.alloc(len(data), align=align, offset=offset)
        if data:
            self.mem.write(src, data)
        if readable:
            self.mem.allow_read(src, max(len(data), 1), "job source")
        return src

    def _destination(self, cap: int, align: int, offset: int, writable: bool):
        dst = self.map.alloc(cap + GUARD, align=align, offset=offset)
        self.mem.write(dst, guard_pattern(dst, cap + GUARD))
        if writable and cap:
            self.mem.allow_write(dst, cap, "job destination")
        return dst

    def compress(self, qs, data: bytes, fmt=Fmt.RAW, level=Level.FAST, huff=Huff.FIXED,
                 cap=None, src_align=64, src_offset=0, dst_align=64, dst_offset=0,
                 gather=None, access=True, name="", irq=1, **fields) -> JobCase:
        """A compress job; cap None gives room for the predicted stream plus 1 KiB.

        ``gather``: list of piece lengths adding up to len(data); each piece gets its own
        buffer and the descriptor points to the list. ``access=False`` opens no part of the
        memory to the job (for jobs that must not read or write data).
        """
        data = bytes(data)
        if cap is None:
            pred = model_result(self.t.cfg, data, fmt, level, huff, fields.get("lanes", 0),
                                fields.get("prime", 0))
            cap = pred.bytes_produced + 1024
        case = JobCase(name or f"compress{len(data)}", data, cap=cap, gather=gather)
        split = segment_count(self.t.cfg, len(data), fields.get("lanes", 0),
                              fields.get("prime", 0)) > 1
        if gather is None:
            case.src = self._source(data, src_align, src_offset, access)
            extra = {}
        else:
            assert sum(gather) == len(data)
            entries = []
            off = 0
            for i, n in enumerate(gather):
                a = self._source(data[off:off + n], 16 if i % 2 else 64, (7 * i) % 61, access)
                entries.append((a, n))
                off += n
            lst = pack_gather_list(entries)
            case.src = self.map.alloc(len(lst), align=16)
            self.mem.write(case.src, lst)
            if access:
                self.mem.allow_read(case.src, len(lst), "gather list")
            extra = {"flag_gather": 1, "gather_cnt": len(entries)}
        case.dst = self._destination(cap, dst_align, dst_offset, access)
        if access and split and cap:
            self.mem.allow_read(case.dst, cap, "split job destination (compaction)")
        extra.update(fields)
        case.desc = Descriptor.compress(
            src_addr=case.src, src_len=len(data), dst_addr=case.dst, dst_cap=cap,
            cmpl_addr=self.drv.next_cmpl(qs), fmt=fmt, level=level, huff=huff,
            job_id=self.drv.next_job_id(), flag_irq=irq, **extra)
        return case

    def decompress(self, qs, stream: bytes, fmt=Fmt.RAW, cap=None, plain=None, src_offset=0,
                   dst_offset=0, access=True, name="", irq=1, **fields) -> JobCase:
        stream = bytes(stream)
        if cap is None:
            cap = (len(plain) if plain is not None else 8 * len(stream)) + 256
        case = JobCase(name or f"decompress{len(stream)}", stream, cap=cap, plain=plain)
        case.src = self._source(stream, 64, src_offset, access)
        case.dst = self._destination(cap, 64, dst_offset, access)
        case.desc = Descriptor.decompress(
            src_addr=case.src, src_len=len(stream), dst_addr=case.dst, dst_cap=cap,
            cmpl_addr=self.drv.next_cmpl(qs), fmt=fmt, job_id=self.drv.next_job_id(),
            flag_irq=irq, **fields)
        return case

    async def post(self, qs, cases):
        entries = await self.drv.post(qs, [c.desc for c in cases])
        for c, e in zip(cases, entries):
            c.entry = e
        return entries

    def expect_axi_error(self, case, status, err):
        """The model does not predict byte counts of a job ended by an AXI error."""
        case.entry.expected = JobResult(status, err, 0, None, None, None, b"")

    def check(self, case) -> List[str]:
        """Destination contents after the record (the record fields are the scoreboard's). A
        case with a ``dictionary`` attribute (preset dictionary jobs) is inflated by zlib with
        that dictionary and must end its stream."""
        out = []
        e = case.entry
        exp = e.expected
        rec = e.record
        if rec is None:
            return [f"{case.name}: no record"]
        if exp.bytes_produced is not None and exp.output is None:
            n = exp.bytes_produced  # content not defined (split job past its capacity)
        elif exp.bytes_produced is not None:
            n = exp.bytes_produced
            got = self.mem.read(case.dst, n)
            if got != exp.output[:n]:
                i = next(k for k in range(n) if got[k] != exp.output[k])
                out.append(f"{case.name}: destination byte {i} of {n} is {got[i]:#04x}, model "
                           f"{exp.output[i]:#04x}")
        else:
            n = min(rec.bytes_produced, case.cap)
        rest = self.mem.read(case.dst + n, case.cap + GUARD - n)
        if rest != guard_pattern(case.dst + n, case.cap + GUARD - n):
            i = next(k for k, b in enumerate(rest) if b != guard_byte(case.dst + n + k))
            out.append(f"{case.name}: destination written at offset {n + i}, past the "
                       f"{n} bytes produced")
        d = case.desc
        zdict = getattr(case, "dictionary", None)
        if d.opcode == Opcode.COMPRESS and rec.status == Status.OK:
            stream = self.mem.read(case.dst, rec.bytes_produced)
            if zdict is None:
                try:
                    plain = zlib.decompress(stream, WBITS[d.fmt])
                    if plain != case.data:
                        out.append(f"{case.name}: output inflates (zlib) to other bytes")
                except zlib.error as exc:
                    out.append(f"{case.name}: zlib cannot inflate the output: {exc}")
            else:
                try:
                    o = zlib.decompressobj(WBITS[d.fmt], zdict=zdict)
                    plain = o.decompress(stream) + o.flush()
                    if plain != case.data or not o.eof:
                        out.append(f"{case.name}: output inflates (zlib, zdict) to other bytes")
                except zlib.error as exc:
                    out.append(f"{case.name}: zlib cannot inflate the output with D: {exc}")
        if d.opcode == Opcode.DECOMPRESS and rec.status == Status.OK and case.plain is not None:
            if self.mem.read(case.dst, rec.bytes_produced) != case.plain:
                out.append(f"{case.name}: output differs from the zlib-compressed original")
        return out

    def check_all(self, cases):
        problems = []
        for c in cases:
            problems += self.check(c)
        for p in problems[:20]:
            self.t.log.error("%s", p)
        assert not problems, f"{len(problems)} destination problem(s); first: {problems[0]}"


def model_btypes(result: JobResult) -> List[int]:
    """BTYPE of every block the model codes, in stream order, with the segment-end and final
    empty blocks (stored and fixed) that close each segment."""
    out = []
    segs = result.detail.blocks
    for k, blocks in enumerate(segs):
        out += [b.btype for b in blocks]
        out.append(0 if k < len(segs) - 1 else 1)
    return out
