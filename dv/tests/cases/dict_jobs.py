"""Preset dictionary jobs of the top-level tests (dv/tests/top/tb_dict_*.py), on top of
``compress_jobs.JobFactory``.

``DictJobs.place`` puts a dictionary D in host memory at any alignment and opens it to reads
(the scoreboard's model reads it there, at ``dict_addr``, as the design does); ``compress`` and
``decompress`` make jobs with ``flag_dict``, ``dict_len`` and ``dict_addr``. ``check`` checks a
finished job's destination: the model's bytes, the guard pattern untouched past them, and for a
compress job that completed OK, Python's zlib inflating the output with ``zdict=D`` (raw: wbits
-15, zlib: 15) to the source; for a decompress job with known plain bytes, the output equal to
them. The record fields are the scoreboard's.
"""

import zlib
from typing import List, Optional

from ampmodel.codes import Fmt, Opcode, Status
from compress_jobs import GUARD, JobCase, guard_byte, guard_pattern

WBITS = {Fmt.RAW: -15, Fmt.ZLIB: 15, Fmt.GZIP: 31}


class DictJobs:
    def __init__(self, jobs):
        self.jobs = jobs
        self.t = jobs.t
        self.mem = jobs.mem
        self.map = jobs.map

    def place(self, d: bytes, offset: int = 0, readable: bool = True) -> int:
        """Address of a fresh copy of ``d`` (``offset`` bytes past a 64-byte boundary)."""
        addr = self.map.alloc(max(len(d), 1), align=64, offset=offset)
        if d:
            self.mem.write(addr, d)
        if readable:
            self.mem.allow_read(addr, max(len(d), 1), "preset dictionary")
        return addr

    @staticmethod
    def _fields(d: Optional[bytes], addr: Optional[int]) -> dict:
        if d is None:
            return {}
        return {"flag_dict": 1, "dict_len": len(d), "dict_addr": addr}

    def compress(self, qs, data: bytes, d: Optional[bytes], fmt=Fmt.RAW, dict_offset=0,
                 dict_addr=None, cap=None, name="", **fields) -> JobCase:
        """A compress job with the preset dictionary ``d`` (None: a plain job); ``cap`` None
        gives room for any stream of the source."""
        if d is not None and dict_addr is None:
            dict_addr = self.place(d, dict_offset)
        extra = dict(fields)
        extra.update(self._fields(d, dict_addr))
        if cap is None:
            cap = self._compress_cap(data)
        c = self.jobs.compress(qs, data, fmt, cap=cap, name=name, **extra)
        c.dictionary = d
        return c

    @staticmethod
    def _compress_cap(data) -> int:
        """Room for any stream of ``data``: stored blocks add 5 bytes per 65535, each segment
        end 5 and the framing at most 14 (the guard check starts past the bytes produced)."""
        return len(data) + len(data) // 64 + 1024

    def decompress(self, qs, stream: bytes, d: Optional[bytes], fmt=Fmt.RAW, plain=None,
                   dict_offset=0, dict_addr=None, cap=None, name="", **fields) -> JobCase:
        if d is not None and dict_addr is None:
            dict_addr = self.place(d, dict_offset)
        extra = dict(fields)
        extra.update(self._fields(d, dict_addr))
        c = self.jobs.decompress(qs, stream, fmt, cap=cap, plain=plain, name=name, **extra)
        c.dictionary = d
        return c

    def check(self, case) -> List[str]:
        out = []
        e = case.entry
        exp = e.expected
        rec = e.record
        if rec is None:
            return [f"{case.name}: no record"]
        if exp.bytes_produced is not None and exp.output is not None:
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
        desc = case.desc
        d = getattr(case, "dictionary", None)
        if desc.opcode == Opcode.COMPRESS and rec.status == Status.OK:
            try:
                o = (zlib.decompressobj(WBITS[desc.fmt], zdict=d) if d is not None
                     else zlib.decompressobj(WBITS[desc.fmt]))
                stream = self.mem.read(case.dst, rec.bytes_produced)
                plain = o.decompress(stream) + o.flush()
                if plain != case.data or not o.eof:
                    out.append(f"{case.name}: output inflates (zlib, zdict) to other bytes")
            except zlib.error as exc:
                out.append(f"{case.name}: zlib cannot inflate the output with D: {exc}")
        if (desc.opcode == Opcode.DECOMPRESS and rec.status == Status.OK
                and case.plain is not None):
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
