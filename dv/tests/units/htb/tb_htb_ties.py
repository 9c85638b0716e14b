"""huff = auto at equal costs (the compression algorithm page, Block type: stored only when
strictly cheaper than both, fixed when not dearer than dynamic): first blocks (pos 0) whose
stored and fixed, stored and dynamic, or fixed and dynamic costs tie, each also after a
dynamic block of known cost (pos carried); the model's costs are checked to tie, every result
against the model."""

import pyuvm

import htb_cases
from ampmodel.blocks import BT_DYNAMIC, BT_FIXED
from ampmodel.codes import Huff
from htb_base import HtbBaseTest


@pyuvm.test()
class HtbTiesTest(HtbBaseTest):
    async def body(self):
        env = self.env
        cases = [("stored=fixed", htb_cases.TIE_STORED_FIXED, BT_FIXED),
                 ("stored=dynamic", htb_cases.TIE_STORED_DYNAMIC, BT_DYNAMIC),
                 ("fixed=dynamic", htb_cases.TIE_FIXED_DYNAMIC, BT_FIXED)]
        reqs = []
        for lane in range(self.n):
            for name, pairs, want in cases:
                r = env.submit(lane, htb_cases.literal_counts(pairs), Huff.AUTO, True, name)
                reqs.append((r, want))
        await env.wait_idle(50000, "ties")
        for r, want in reqs:
            p = r.plan
            c = {"stored": p.cost_stored, "fixed": p.cost_fixed, "dynamic": p.cost_dynamic}
            a, b = r.name.split("=")
            assert c[a] == c[b] and p.btype == want, f"{r.name}: stimulus costs {c}"
        # The same blocks after a one-literal dynamic block: pos carried from its cost.
        for name, pairs, _ in cases:
            env.submit(0, htb_cases.single(lits=[7]), Huff.DYNAMIC, True, "lead-in")
            env.submit(0, htb_cases.literal_counts(pairs), Huff.AUTO, False, name + " after")
        await env.wait_idle(50000, "ties after a block")
