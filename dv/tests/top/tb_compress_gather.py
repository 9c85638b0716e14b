"""Compress jobs whose source is a gather list: pieces of 1 byte to several KiB, zero-length
pieces, unaligned piece addresses, pieces that cross 4 KiB; the stream must equal the model's
for the concatenated source (formats page, gather list entry)."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


@pyuvm.test()
class TbCompressGather(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 305, "rd_latency": 40}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        seed = self.tbcfg.seed
        await d.enable()
        qs = await d.setup_queue(1, 4, msi=True)
        cases = []
        layouts = [[1], [0, 5, 0, 7], [4096, 1, 4095], [100] * 30, [9000, 0, 3333],
                   [1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13]]
        for i, pieces in enumerate(layouts):
            data = casegen.mixed(seed + i, sum(pieces))
            cases.append(jobs.compress(qs, data, (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3],
                                       (Level.FAST, Level.DEFAULT)[i % 2], gather=pieces,
                                       name=f"gather{i}"))
        # Zero source bytes with an empty list is valid.
        c = jobs.compress(qs, b"", Fmt.GZIP, Level.FAST, name="gather_empty")
        c.desc = c.desc.copy(flag_gather=1, gather_cnt=0)
        cases.append(c)
        await jobs.post(qs, cases)
        await d.wait_idle([qs], timeout_cycles=500_000)
        jobs.check_all(cases)
