"""Symbol rate of dynamic blocks with no backpressure and a two-cycle read latency, measured
from the first to the last output beat and printed. Streams (hand-built, dv/tests/cases/
inflate_dynamic.py): 40,000 literals whose codes are 4 and 5 bits (two resolve in one
first-level table read: the inflate lane page's two literals per cycle), 12,000 matches of
length 3 to 6 at distances 1 to 8 with short codes (one match per cycle), and zlib level-6
text and binary (the mix). The two hand-built rates are checked against the rates the lane
is designed for (two literals per cycle, one match per cycle) with an allowance of 64 cycles
for the pipeline at the start and end of the span; the zlib figures are printed only."""

import random
import zlib

import pyuvm

import casegen
import ilane_cases as C
import inflate_dynamic as D
from ilane_base import IlaneBaseTest
from ilane_env import Job, Timing

ALLOWANCE = 64  # cycles of pipeline fill and drain inside the measured span


@pyuvm.test()
class IlaneRateDynamicTest(IlaneBaseTest):
    def timing(self):
        return Timing.none()

    async def measure(self, name, raw, plain, nsym, rate):
        job = Job(raw, "raw", plain=plain, name=f"rate/{name}")
        await self.run_jobs([job], name)
        if not job.done or job.first_out_cycle is None:
            self.env.violation(f"{job}: no rate measured")
            return
        span = job.last_out_cycle - job.first_out_cycle + 1
        sym_rate = nsym / span if nsym else 0.0
        self.record(f"dynamic, {name}: {len(plain)} output bytes, {nsym} symbols in {span} "
                    f"cycles: {len(plain) / span:.3f} output B/cycle, {sym_rate:.3f} symbols/"
                    f"cycle (design rate {rate if rate else '-'})")
        if rate and span > nsym / rate + ALLOWANCE:
            self.env.violation(f"{name}: {sym_rate:.3f} symbols per cycle, the lane's rate is "
                               f"{rate} ({span} cycles for {nsym} symbols, allowance "
                               f"{ALLOWANCE})")

    async def body(self):
        rng = random.Random(self.seed)
        # Literals: 15 of 4 bits, one of 5 bits and the end of block at 5 bits (complete).
        lits = list(range(0x30, 0x40))
        lit_lens = [0] * 257
        for s in lits[:15]:
            lit_lens[s] = 4
        lit_lens[lits[15]] = 5
        lit_lens[256] = 5
        items = [("L", rng.choice(lits[:15])) for _ in range(40000)]
        w = D.BitOut()
        D.DynBlock(items, lit_lens=lit_lens, dist_lens=[0]).write(w, final=True)
        plain = D.plain_of(items)
        assert D.zlib_ok(w.value(), plain)
        await self.measure("literals of 4 bits", w.value(), plain, len(items), 2.0)
        # Matches: 8 literals, then lengths 3..6 at distances 1..8.
        items = [("L", b) for b in rng.randbytes(8)]
        for _ in range(12000):
            items.append(("M", rng.randint(3, 6), rng.randint(1, 8)))
        w = D.BitOut()
        D.DynBlock(items).write(w, final=True)
        plain = D.plain_of(items)
        assert D.zlib_ok(w.value(), plain)
        await self.measure("matches of 3 to 6 bytes", w.value(), plain, 12000, 1.0)
        for kind in ("text", "binary"):
            data = casegen.KINDS[kind](71, 64 * 1024)
            s = C.zstream(data, 6, zlib.Z_DEFAULT_STRATEGY, "raw")
            nsym = sum(1 for n, _, _ in __import__("ampmodel.inflate_stream",
                                                   fromlist=["parse"]).parse(s, 0)
                       if n in ("literal", "length"))
            await self.measure(f"zlib level 6 {kind}", s, data, nsym, None)
