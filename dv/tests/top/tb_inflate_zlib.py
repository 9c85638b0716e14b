"""Decompress jobs over Python zlib streams (requirements, verification: every zlib stream at
levels 0 to 9 with the default, filtered, Huffman-only, RLE and fixed strategies, in raw, zlib
and gzip form, inflates to its input). Server: all 150 combinations of level, strategy and
format; bring-up: levels 0, 1, 6 and 9 with every strategy and format (60). Inputs rotate over
text, binary, runs, mixed and overlapping data of 0 to 600 bytes (zlib's dynamic blocks from
level 1 up, stored blocks at level 0; the top level simulates about 170 core cycles per second
and a dynamic block costs its table build, so the streams are short; the inflate-lane bench
runs the same combinations on longer data). Every record and
output is checked against the model, every output against zlib's input, and the test asserts
that every job completed with OK (the stimulus is valid by construction)."""

import os
import random
import sys
import zlib

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Status  # noqa: E402
from compress_jobs import WBITS, JobFactory  # noqa: E402
from inflate_jobs import wait_cycles  # noqa: E402
from inflate_streams import check_valid  # noqa: E402

STRATEGIES = (zlib.Z_DEFAULT_STRATEGY, zlib.Z_FILTERED, zlib.Z_HUFFMAN_ONLY, zlib.Z_RLE,
              zlib.Z_FIXED)
KINDS = ("text", "binary", "runs", "mixed", "overlaps")


@pyuvm.test()
class TbInflateZlib(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 4_000_000, "seed": 401, "rd_latency": 20, "wr_latency": 10}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        nq = min(2, self.cfg.num_queues)
        queues = [await d.setup_queue((4 + k) % self.cfg.num_queues, 5, msi=True)
                  for k in range(nq)]
        levels = range(10) if self.cfg.num_ilanes > 1 else (0, 1, 6, 9)
        per_q = [[] for _ in queues]
        cases = []
        i = 0
        for level in levels:
            for s, strategy in enumerate(STRATEGIES):
                for fmt in (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP):
                    kind = KINDS[(level * 5 + s + fmt) % 5]
                    n = rng.choice((0, 1, 60, 200, 400, 600))
                    plain = casegen.KINDS[kind](level * 100 + s * 10 + fmt, n)
                    c = zlib.compressobj(level, zlib.DEFLATED, WBITS[fmt], 8, strategy)
                    stream = c.compress(plain) + c.flush()
                    check_valid(stream, plain, fmt, f"L{level}/S{strategy}/{fmt.name}")
                    case = jobs.decompress(queues[i % nq], stream, fmt, plain=plain,
                                           src_offset=rng.randrange(64),
                                           dst_offset=rng.randrange(64),
                                           name=f"L{level}/S{strategy}/{fmt.name}/{kind}{n}")
                    per_q[i % nq].append(case)
                    cases.append(case)
                    i += 1
        batch = 12
        for k in range(0, max(len(p) for p in per_q), batch):
            posted = []
            for qs, mine in zip(queues, per_q):
                part = mine[k:k + batch]
                if part:
                    await jobs.post(qs, part)
                    posted += part
            await d.wait_idle(queues, timeout_cycles=wait_cycles(posted))
        jobs.check_all(cases)
        bad = [c.name for c in cases if c.entry.record.status != Status.OK]
        assert not bad, f"{len(bad)} of {len(cases)} zlib streams not OK: {bad[:5]}"
        self.log.info("%d zlib streams inflated to their input", len(cases))
