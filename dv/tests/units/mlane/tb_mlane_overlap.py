"""Overlapping matches: patterns of period 1 to 15 (the match overlaps the bytes it copies),
each alone and embedded in random bytes, at both levels."""

import pyuvm

import casegen
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment


@pyuvm.test()
class MlaneOverlapTest(MlaneBaseTest):
    async def body(self):
        rng = self.rng
        segs = []
        for period in range(1, 16):
            pat = rng.randbytes(period)
            for level in (Level.FAST, Level.DEFAULT):
                segs.append(Segment(pat * (700 // period + 1), level, name=f"p{period}/L{level}"))
                data = rng.randbytes(rng.randint(0, 20)) + pat * rng.randint(2, 90) + \
                    rng.randbytes(rng.randint(1, 20))
                segs.append(Segment(data, level, name=f"p{period}e/L{level}"))
        segs.append(Segment(casegen.overlaps(3, 30000), Level.FAST, name="overlaps"))
        segs.append(Segment(casegen.overlaps(4, 30000), Level.DEFAULT, name="overlaps_lazy"))
        await self.run_segments(segs, "overlap")
