"""Compress jobs, huff=fixed, on one queue: lengths 0 to 70000 (empty, one byte, one window,
past 4 KiB, past a 65535-byte block), every format and both levels, over text, binary, runs and
incompressible data, with aligned and unaligned source and destination addresses.

Checks (per the compression algorithm page and the formats page): each record against the
reference model (the scoreboard), the destination bytes equal the model's stream byte for byte,
nothing written past it, and Python's zlib inflates every output to its source.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


@pyuvm.test()
class TbCompressBasic(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_000_000, "seed": 301, "rd_latency": 30, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(1, 5, msi=True)
        sizes = [0, 1, 2, 3, 8, 9, 100, 4096, 4097, 20000, 70000]
        kinds = ["text", "binary", "runs", "incompressible"]
        cases = []
        for i, n in enumerate(sizes):
            kind = kinds[i % 4]
            data = casegen.KINDS[kind](500 + i, n)
            for k, fmt in enumerate((Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)):
                level = (Level.FAST, Level.DEFAULT)[(i + k) % 2]
                cases.append(jobs.compress(qs, data, fmt, level, src_offset=(i * 5 + k) % 64,
                                           dst_offset=(i * 11 + 3 * k) % 64,
                                           name=f"{kind}{n}/{fmt.name}/L{level}"))
        for k in range(0, len(cases), 8):
            await jobs.post(qs, cases[k:k + 8])
            await d.wait_idle([qs], timeout_cycles=600_000)
        jobs.check_all(cases)
