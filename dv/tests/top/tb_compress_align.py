"""Compress jobs at every source alignment: one job per start offset in a bus word
(DATA_BYTES offsets), with lengths that put the end at every offset in a bus word too, one
short job (1 to 9 bytes) per start offset, and sources that cross a 4 KiB boundary a few bytes
after their start; destinations unaligned. Every format, both levels, text, binary, runs,
incompressible and overlapping-pattern data.

Checks (compression algorithm page, formats page): each record against the reference model,
the destination bytes equal the model's stream byte for byte and nothing is written past it,
and Python's zlib inflates every output to its source."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

KINDS = ("text", "binary", "runs", "incompressible", "overlaps")
FMTS = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)
PAGE = 4096
LONG_LEN = 300  # not a multiple of any bus width: the end offset moves with the start offset


@pyuvm.test()
class TbCompressAlign(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 312, "rd_latency": 30, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        nb = self.cfg.axi_data_w // 8
        seed = self.tbcfg.seed
        await d.enable()
        qs = await d.setup_queue(0, 5, msi=True)
        plan = []  # (name, length, source alignment, source offset)
        for off in range(nb):
            plan.append((f"off{off}", LONG_LEN, 64, off))
            plan.append((f"short{off}", 1 + off % 9, 64, off))
        for before in (1, 3, nb - 1, nb, nb + 5):
            plan.append((f"page{before}", 700, PAGE, PAGE - before))
        cases = []
        ends = set()
        for i, (name, n, align, off) in enumerate(plan):
            kind = KINDS[i % len(KINDS)]
            data = casegen.KINDS[kind](seed + i, n)
            c = jobs.compress(qs, data, FMTS[i % 3], (Level.FAST, Level.DEFAULT)[(i // 3) % 2],
                              src_align=align, src_offset=off, dst_offset=(i * 13) % 64,
                              name=f"{name}/{kind}")
            assert c.src % nb == off % nb
            ends.add((c.src + n) % nb)
            cases.append(c)
        assert {c.src % nb for c in cases} == set(range(nb))
        assert ends == set(range(nb)), "the lengths do not reach every end offset"
        for k in range(0, len(cases), 16):
            await jobs.post(qs, cases[k:k + 16])
            await d.wait_idle([qs], timeout_cycles=200_000)
        jobs.check_all(cases)
