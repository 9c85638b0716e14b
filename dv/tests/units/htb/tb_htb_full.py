"""Full token-buffer halves: blocks of exactly TOKBUF_DEPTH tokens (all literals, all
matches over many distances, a mix), a 65535-byte block and the largest blocks of long inputs;
huff dynamic and auto on every lane; every result against the model."""

import pyuvm

import htb_cases
from ampmodel.codes import Huff
from htb_base import HtbBaseTest
from htb_env import Timing


@pyuvm.test()
class HtbFullTest(HtbBaseTest):
    def timing(self):
        return Timing(tbl_stall=0.1, burst=2)

    async def body(self):
        env = self.env
        tb = self.cfg.tokbuf_depth
        for k in range(2):
            for kind in ("lit", "match", "mix"):
                hist = htb_cases.full_block(self.rng, tb, kind)
                assert sum(hist[0]) == tb + 1
                for huff in (Huff.DYNAMIC, Huff.AUTO):
                    env.submit(self.rng.randrange(self.n), hist, huff, name=f"full {kind}")
        # 65535 source bytes: 254 matches of 258 bytes and three literals.
        h65k = htb_cases.single(285, 254, 0, 254, lits=[1, 2, 3])
        assert h65k[2] == 65535
        for huff in (Huff.DYNAMIC, Huff.AUTO):
            env.submit(self.rng.randrange(self.n), h65k, huff, name="65535 bytes")
        for kind in ("runs", "text"):
            hists = htb_cases.data_hists(kind, 4, 300000, self.cfg)
            big = max(hists, key=lambda h: h[2])
            for huff in (Huff.DYNAMIC, Huff.AUTO):
                env.submit(self.rng.randrange(self.n), big, huff, name=f"{kind} {big[2]} bytes")
        await env.wait_idle(200000, "full")
        assert any(r.src_bytes == 65535 for r in env.completed), "no 65535-byte block"
