"""Decompress jobs over Python zlib streams: levels 0 to 9 with the default, filtered,
Huffman-only, RLE and fixed strategies, in raw, zlib and gzip form (requirements, verification).
Streams with a dynamic-Huffman block complete with UNSUPPORTED / UNSUP_DYN_BLOCK at that
block's first bit in this release (decompression semantics page), with the bytes decoded before
it written; the others complete OK and their output equals the original bytes."""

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

STRATEGIES = (zlib.Z_DEFAULT_STRATEGY, zlib.Z_FILTERED, zlib.Z_HUFFMAN_ONLY, zlib.Z_RLE,
              zlib.Z_FIXED)


@pyuvm.test()
class TbInflateZlib(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 4_000_000, "seed": 401, "rd_latency": 40, "wr_latency": 20}

    async def body(self):
        d = self.drv
        jobs = JobFactory(self)
        rng = random.Random(self.tbcfg.seed)
        await d.enable()
        qs = await d.setup_queue(4 % self.cfg.num_queues, 5, msi=True)
        cases = []
        ok = 0
        for level in range(10):
            for s, strategy in enumerate(STRATEGIES):
                fmt = (Fmt.RAW, Fmt.ZLIB, Fmt.GZIP)[(level + s) % 3]
                kind = ("text", "binary", "runs", "mixed", "overlaps")[(level * 5 + s) % 5]
                plain = casegen.KINDS[kind](level * 10 + s, rng.choice((0, 1, 700, 3000, 9000)))
                c = zlib.compressobj(level, zlib.DEFLATED, WBITS[fmt], 8, strategy)
                stream = c.compress(plain) + c.flush()
                case = jobs.decompress(qs, stream, fmt, plain=plain,
                                       src_offset=rng.randrange(64),
                                       dst_offset=rng.randrange(64),
                                       name=f"L{level}/S{strategy}/{fmt.name}/{kind}")
                cases.append(case)
        for k in range(0, len(cases), 10):
            entries = await jobs.post(qs, cases[k:k + 10])
            ok += sum(1 for e in entries if e.expected.status == Status.OK)
            await d.wait_idle([qs], timeout_cycles=wait_cycles(cases[k:k + 10]))
        jobs.check_all(cases)
        self.log.info("%d of %d streams decoded in full (the others hold a dynamic block)", ok,
                      len(cases))
        assert ok >= 20, "too few streams without a dynamic block: the stimulus is wrong"
