"""huff = auto on the blocks of real inputs, a segment's blocks in order on one lane (first
block with req_first, pos carried): random bytes choose stored, tiny inputs fixed, text and
binary dynamic; the model's choices are checked to include all three, every result against
the model."""

import pyuvm

import htb_cases
from ampmodel.blocks import BT_DYNAMIC, BT_FIXED, BT_STORED
from ampmodel.codes import Huff
from htb_base import HtbBaseTest
from htb_env import Timing


@pyuvm.test()
class HtbAutoTest(HtbBaseTest):
    def timing(self):
        return Timing(res_stall=0.3, tbl_stall=0.2, hdr_stall=0.2, burst=3)

    async def body(self):
        env = self.env
        inputs = [("incompressible", 40000), ("text", 60000), ("binary", 50000),
                  ("mixed", 90000), ("runs", 30000)]
        lane = 0
        for i, (kind, n) in enumerate(inputs):
            hists = htb_cases.data_hists(kind, 10 + i, n, self.cfg)
            for k, h in enumerate(hists):
                env.submit(lane, h, Huff.AUTO, first=(k == 0), name=f"{kind} block {k}")
            lane = (lane + 1) % self.n
        for data in (b"a", b"ab", b"hello", b"abcabcabcabc"):
            h = htb_cases.single(lits=list(data))
            env.submit(self.rng.randrange(self.n), h, Huff.AUTO, first=True, name=f"tiny {data}")
        await env.wait_idle(300000, "auto")
        by = {}
        for r in env.completed:
            by.setdefault(r.name.split()[0], set()).add(r.btype)
        assert by["incompressible"] == {BT_STORED}, by
        assert by["tiny"] == {BT_FIXED}, by
        assert BT_DYNAMIC in by["text"], by
        self.record(f"auto block types by input: { {k: sorted(v) for k, v in by.items()} }")
