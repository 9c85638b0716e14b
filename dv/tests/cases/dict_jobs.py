"""Preset dictionary jobs of the top-level tests (dv/tests/top/tb_dict_*.py), on top of
``compress_jobs.JobFactory``.

``DictJobs.place`` puts a dictionary D in host memory at any alignment and opens it to reads
(the scoreboard's model reads it there, at ``dict_addr``, as the design does); ``compress`` and
``decompress`` make jobs with ``flag_dict``, ``dict_len`` and ``dict_addr``. ``check`` checks a
finished job's destination: the model's bytes, the guard pattern untouched past them, and for a
compress job that completed OK, Python's zlib inflating the output with ``zdict=D`` to the
source; for a decompress job with known plain bytes, the output equal to them. That is
``JobFactory.check`` (compress_jobs), which reads the case's ``dictionary``; the record fields
are the scoreboard's.
"""

from typing import List, Optional

from ampmodel.codes import Fmt
from compress_jobs import JobCase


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
        """Destination contents, inflated with the case's dictionary (``JobFactory.check``)."""
        return self.jobs.check(case)

    def check_all(self, cases):
        self.jobs.check_all(cases)
