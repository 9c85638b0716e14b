"""Dynamic-Huffman blocks complete with UNSUPPORTED / UNSUP_DYN_BLOCK at the block's first bit:
zlib's default, filtered, Huffman-only and RLE strategies in raw, zlib and gzip; a dynamic
block after stored and fixed blocks (their output written first, at an unaligned bit
position); each followed by a normal job."""

import zlib

import pyuvm

import casegen
import ilane_cases as C
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing

STRATEGIES = {"default": zlib.Z_DEFAULT_STRATEGY, "filtered": zlib.Z_FILTERED,
              "huffman": zlib.Z_HUFFMAN_ONLY, "rle": zlib.Z_RLE}


def append_bits(b, data):
    """Append a byte-aligned raw stream's bits at the current (any) bit position."""
    for x in data:
        b.bits(x, 8)
    return b


@pyuvm.test()
class IlaneDynamicTest(IlaneBaseTest):
    def timing(self):
        return Timing.random(0.2, burst=3)

    async def body(self):
        ok = casegen.text(1, 400)
        okz = C.zstream(ok, 6, zlib.Z_FIXED, "raw")
        jobs = []
        text = casegen.text(20, 5000)
        for sname, strat in sorted(STRATEGIES.items()):
            for fmt in ("raw", "zlib", "gzip"):
                s = C.zstream(text, 6, strat, fmt)
                jobs.append(Job(s, fmt, name=f"dyn/{sname}/{fmt}"))
                jobs.append(Job(okz, "raw", plain=ok, name=f"ok_after/{sname}/{fmt}"))
        dyn = C.zstream(text, 9, zlib.Z_DEFAULT_STRATEGY, "raw")
        pre = casegen.binary(3, 100)
        jobs.append(Job(C.Bits().stored(pre).raw(dyn).value(), "raw", name="stored+dyn"))
        for k in range(1, 9):
            b = C.Bits().fixed(C.lits(pre[:k]) + [("M", 3, 1)] * (k % 3))
            jobs.append(Job(append_bits(b, dyn).value(), "raw", name=f"fixed{k}+dyn"))
            jobs.append(Job(okz, "raw", plain=ok, name=f"ok_after/fixed{k}+dyn"))
        await self.run_jobs(jobs, "dynamic", factor=3)
