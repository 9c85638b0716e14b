"""Corner inputs of the compression algorithm page and the requirements at the top level: a
258-byte match at distance exactly CWIN_BYTES, runs far past 258, patterns of period 1 to 15
(overlapping matches), more tokens than a token-buffer half (several blocks), 65535-byte block
limits, and inputs that end one, two and three bytes after a window boundary."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Level  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402


@pyuvm.test()
class TbCompressCorner(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 3_000_000, "seed": 308}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        cfg = self.cfg
        await d.enable()
        qs = await d.setup_queue(0, 4, msi=True)
        inputs = [
            ("window_edge", casegen.window_edge(1, cfg.cwin_bytes)),
            ("zeros", bytes(70000)),
            ("overlaps", casegen.overlaps(2, 12000)),
            ("literals", casegen.incompressible(3, cfg.tokbuf_depth * 2 + 5)),
            ("runs", casegen.runs(5, 140000)),
        ]
        W = cfg.clane_bytes
        for extra in (1, 2, 3, W - 1):
            inputs.append((f"tail{extra}", casegen.text(extra, 16 * W + extra)))
        for period in (1, 2, 3, 7, 15):
            inputs.append((f"period{period}", bytes(range(1, period + 1)) * (600 // period)))
        cases = []
        for i, (name, data) in enumerate(inputs):
            cases.append(jobs.compress(qs, data, (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[i % 3],
                                       (Level.FAST, Level.DEFAULT)[i % 2], name=name))
        for k in range(0, len(cases), 8):
            await jobs.post(qs, cases[k:k + 8])
            await d.wait_idle([qs], timeout_cycles=1_500_000)
        jobs.check_all(cases)
        toks = cases[0].entry.expected.tokens[0]
        assert ("M", 258, cfg.cwin_bytes) in toks, "model has no 258-byte match at CWIN_BYTES"
