"""Compress jobs at the top of the length range: 1 MiB (the largest length the tests use) and
1 MiB - 1 bytes, mixed text, binary, runs and incompressible stretches, level default in gzip
and level fast in raw, lanes=1 (each job is one segment on one lane; many
blocks, each cut at the token-buffer depth or at 65535 source bytes).

Checks: the records against the reference model (bytes consumed and produced, CRC-32), the
destination bytes equal the model's stream byte for byte with nothing written past them, and
Python's zlib inflates each output to its source."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402

MIB = 1 << 20


@pyuvm.test()
class TbCompressLarge(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2 * MIB // 4 + 200_000, "seed": 316, "rd_latency": 50,
                "wr_latency": 30}

    async def body(self):
        d = self.drv
        W = self.cfg.clane_bytes
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 2, msi=True)
        seed = self.tbcfg.seed
        cases = [
            jobs.compress(qs, casegen.mixed(seed, MIB), Fmt.GZIP, Level.DEFAULT, lanes=1,
                          src_offset=17, dst_offset=5, name="large/1MiB/gzip"),
            jobs.compress(qs, casegen.mixed(seed + 1, MIB - 1), Fmt.RAW, Level.FAST, lanes=1,
                          src_offset=0, dst_offset=33, name="large/1MiB-1/raw"),
        ]
        # Two jobs on two lanes at once: the time is about one job's lane time.
        await jobs.post(qs, cases)
        await d.wait_idle([qs], timeout_cycles=2 * MIB // W + 100_000)
        jobs.check_all(cases)
