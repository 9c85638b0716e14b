"""Random inputs of every kind and length 0 to 20000 at both levels, back to back, with random
input gaps and token backpressure."""

import pyuvm

import casegen
from mlane_base import MlaneBaseTest
from mlane_env import Segment, Timing


@pyuvm.test()
class MlaneRandomTest(MlaneBaseTest):
    def timing(self):
        return Timing(in_gap=0.2, tok_stall=0.2, seg_gap=0.3, burst=4)

    async def body(self):
        rng = self.rng
        kinds = sorted(casegen.KINDS)
        segs = []
        total = 0
        budget = 300000 if self.W == 8 else 150000
        i = 0
        while total < budget:
            kind = rng.choice(kinds)
            r = rng.random()
            n = rng.randint(0, 40) if r < 0.3 else rng.randint(41, 3000) if r < 0.85 else \
                rng.randint(3001, 20000)
            data = casegen.KINDS[kind](rng.getrandbits(32), n)
            segs.append(Segment(data, rng.randint(0, 1), name=f"rand{i}/{kind}",
                                tag=rng.getrandbits(4)))
            total += n
            i += 1
        await self.run_segments(segs, "random")
