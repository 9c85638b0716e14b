"""Heavy stalls: input valid low and token ready low most of the time, in long bursts, over
text, runs and binary at both levels; presented token beats must hold still until taken."""

import pyuvm

import casegen
from mlane_base import MlaneBaseTest
from mlane_env import Segment, Timing


@pyuvm.test()
class MlaneStallTest(MlaneBaseTest):
    def timing(self):
        return Timing(in_gap=0.5, tok_stall=0.7, seg_gap=0.5, burst=12)

    async def body(self):
        rng = self.rng
        segs = []
        for i in range(24):
            kind = ("text", "runs", "binary", "overlaps", "mixed", "incompressible")[i % 6]
            n = rng.choice((0, 5, 100, 1500, 5000))
            segs.append(Segment(casegen.KINDS[kind](i, n), i % 2, name=f"stall{i}/{kind}"))
        await self.run_segments(segs, "stall")
