"""A few directed blocks on lane 0, no backpressure: one literal (fixed under auto, dynamic
under dynamic), a text block and a random-byte block under auto (dynamic, stored); every
result against the model."""

import pyuvm

import htb_cases
from ampmodel.blocks import BT_DYNAMIC, BT_FIXED, BT_STORED
from ampmodel.codes import Huff
from htb_base import HtbBaseTest


@pyuvm.test()
class HtbSmokeTest(HtbBaseTest):
    async def body(self):
        env = self.env
        one = htb_cases.single(lits=[0x61])
        reqs = [env.submit(0, one, Huff.DYNAMIC, True, "one literal"),
                env.submit(0, one, Huff.AUTO, False, "one literal"),
                env.submit(0, htb_cases.data_hists("text", 1, 20000, self.cfg)[0], Huff.AUTO,
                           False, "text"),
                env.submit(0, htb_cases.data_hists("incompressible", 2, 3000, self.cfg)[0],
                           Huff.AUTO, True, "random bytes")]
        await env.wait_idle(20000, "smoke")
        want = [BT_DYNAMIC, BT_FIXED, BT_DYNAMIC, BT_STORED]
        got = [r.plan.btype for r in reqs]
        assert got == want, f"model types {got}: the stimulus does not reach its cases"
        for r in reqs:
            self.record(f"{r.name} huff {Huff(r.huff).name}: type {r.btype}, request to res "
                        f"{r.t_res - r.t_req} cycles, to end {r.t_end - r.t_req}")
