"""All lanes requesting at once and keeping their requests up: round-robin service (the
handshake order rotates, no lane waits for more than NUM_CLANES - 1 other requests), results in
request order per lane and over the lanes, with backpressure on one lane stalling the others'
results behind it; every result against the model."""

import pyuvm

import htb_cases
from ampmodel.codes import Huff
from htb_base import HtbBaseTest
from htb_env import Timing


@pyuvm.test()
class HtbLanesTest(HtbBaseTest):
    def timing(self):
        return Timing(tbl_stall=0.2, hdr_stall=0.2, burst=8, max_outstanding=2)

    async def body(self):
        env = self.env
        tb = self.cfg.tokbuf_depth
        per_lane = 12
        for k in range(per_lane):
            for lane in range(self.n):
                hist = htb_cases.random_hist(self.rng, tb, 500)
                env.submit(lane, hist, Huff.DYNAMIC if k % 2 else Huff.AUTO, name=f"b{k}")
        await env.wait_idle(300000, "lanes")
        order = env.accept_order
        assert sorted(order) == sorted(list(range(self.n)) * per_lane)
        # While every lane has a request pending, each window of NUM_CLANES handshakes serves
        # every lane once.
        head = order[:self.n * 4]
        for i in range(0, len(head) - self.n + 1, self.n):
            assert sorted(head[i:i + self.n]) == list(range(self.n)), f"order {head}"
        self.record(f"handshake order of the first {len(head)} requests: {head}")
