"""Compress output past dst_cap: exactly dst_cap bytes are written and nothing beyond, status
OUTPUT_OVERFLOW / OUTPUT_FULL with bytes_produced = dst_cap (compression algorithm page,
completion of a compress job); capacities 0, 1, one short of the stream, and mid-stream, in
every format; a capacity equal to the stream completes OK."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level, Status  # noqa: E402
from ampmodel.job import compress_bytes  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


@pyuvm.test()
class TbCompressOverflow(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 302, "rd_latency": 20, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(2, 4, msi=True)
        data = casegen.text(7, 6000)
        cases = []
        for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
            full = len(compress_bytes(data, self.cfg, fmt, Level.FAST)[0])
            for cap in (0, 1, full // 2, full - 1, full):
                cases.append(jobs.compress(qs, data, fmt, Level.FAST, cap=cap, dst_offset=cap % 7,
                                           name=f"{fmt.name}/cap{cap}"))
        await jobs.post(qs, cases)
        await d.wait_idle([qs], timeout_cycles=400_000)
        for c in cases:
            want = Status.OK if c.cap >= len(c.entry.expected.output) and \
                c.entry.expected.status == Status.OK else Status.OUTPUT_OVERFLOW
            assert c.entry.expected.status == want
        jobs.check_all(cases)
