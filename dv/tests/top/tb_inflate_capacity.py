"""Decompress output past dst_cap: exactly dst_cap bytes are written, OUTPUT_OVERFLOW /
OUTPUT_FULL at bit offset 0 (decompression semantics page), for stored and fixed streams and
capacities 0, 1, mid-stream and one short; an exact capacity completes OK. (Stateful jobs, those
without both flag_first and flag_last, run through the context record: tb_inflate_stateful.)"""

import os
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt  # noqa: E402
from compress_jobs import WBITS, JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402


@pyuvm.test()
class TbInflateCapacity(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 404, "rd_latency": 30, "wr_latency": 30}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(2, 5, msi=True)
        plain = casegen.text(6, 5000)
        cases = []
        for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
            for level in (0, 9):
                c = zlib.compressobj(level, zlib.DEFLATED, WBITS[fmt], 8, zlib.Z_FIXED)
                s = c.compress(plain) + c.flush()
                for cap in (0, 1, 2500, len(plain) - 1, len(plain)):
                    cases.append(jobs.decompress(qs, s, fmt, cap=cap, plain=plain,
                                                 dst_offset=cap % 13,
                                                 name=f"{fmt.name}/L{level}/cap{cap}"))
        for k in range(0, len(cases), 12):
            await jobs.post(qs, cases[k:k + 12])
            await d.wait_idle([qs], timeout_cycles=wait_cycles(cases[k:k + 12]))
        jobs.check_all(cases)
