"""Random histograms on every lane at once, huff dynamic or auto, random first-block flags (so
pos chains over several blocks), random backpressure on res, tbl and hdr in bursts and random
request gaps; every result against the model."""

import pyuvm

import htb_cases
from ampmodel.codes import Huff
from htb_base import HtbBaseTest
from htb_env import Timing


@pyuvm.test()
class HtbRandomTest(HtbBaseTest):
    def timing(self):
        return Timing(res_stall=0.3, tbl_stall=0.3, hdr_stall=0.3, req_gap=0.2, burst=4)

    async def body(self):
        env = self.env
        tb = self.cfg.tokbuf_depth
        per_lane = 24 if self.n > 2 else 40
        for k in range(per_lane):
            for lane in range(self.n):
                max_tok = self.rng.choice((8, 100, 1000, tb))
                if k % 6 == 5:
                    # Uniform random bytes: where auto chooses stored.
                    hist = htb_cases.single(lits=self.rng.randbytes(self.rng.randint(1, tb)))
                else:
                    hist = htb_cases.random_hist(self.rng, tb, max_tok)
                env.submit(lane, hist, self.rng.choice((Huff.DYNAMIC, Huff.AUTO)),
                           name=f"random {k}")
        await env.wait_idle(400000, "random")
        types = {r.plan.btype for r in env.completed if r.huff == Huff.AUTO}
        assert len(types) == 3, f"auto chose only types {types}: the stimulus is too narrow"
        assert any(not r.first for r in env.completed), "no block after a first block"
