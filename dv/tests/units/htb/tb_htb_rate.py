"""Latency and sustained rate for full alphabets (every symbol used), no backpressure.
Latency: one request at a time on one lane, cycles from the request handshake to the res beat,
to the last tbl beat and to the last hdr beat (the end of the result), for huff = dynamic and
huff = auto; the architecture's budget (table builder; the segment conveyor's short segment end)
is at most 400 cycles from request to result for full alphabets, asserted on the end of the
result in both modes. Rate: every lane keeps two requests posted (huff = dynamic); the interval
between result ends over the middle half must be at most 512 cycles per table."""

import pyuvm

import htb_cases
from ampmodel.codes import Huff
from htb_base import HtbBaseTest
from htb_env import Timing

LATENCY_BUDGET = 400
RATE_BUDGET = 512


@pyuvm.test()
class HtbRateTest(HtbBaseTest):
    def timing(self):
        return Timing(max_outstanding=1)

    async def body(self):
        env = self.env
        tb = self.cfg.tokbuf_depth
        lat = []
        for k in range(4):
            r = env.submit(0, htb_cases.full_alphabet(self.rng, tb), Huff.DYNAMIC, name="lat")
            await env.wait_idle(20000, "latency")
            lat.append((r.t_res - r.t_req, r.t_tbl - r.t_req, r.t_end - r.t_req))
        lat_auto = []
        for k in range(2):
            r = env.submit(0, htb_cases.full_alphabet(self.rng, tb), Huff.AUTO, name="lat auto")
            await env.wait_idle(20000, "latency")
            lat_auto.append(r.t_end - r.t_req)
            self.record(f"full alphabet, huff auto ({r.btype}): request to res "
                        f"{r.t_res - r.t_req}, to end {r.t_end - r.t_req} cycles")
        worst = max(x[2] for x in lat)
        worst_auto = max(lat_auto)
        self.record(f"full alphabet, huff dynamic, request to res / last tbl / last hdr: "
                    f"{lat} cycles; worst {worst}, huff auto worst {worst_auto} (budget "
                    f"{LATENCY_BUDGET})")
        env.timing.max_outstanding = 2
        nreq = 10 * self.n
        for k in range(nreq):
            env.submit(k % self.n, htb_cases.full_alphabet(self.rng, tb), Huff.DYNAMIC,
                       name="rate")
        await env.wait_idle(400000, "rate")
        ends = sorted(r.t_end for r in env.completed if r.name == "rate")
        lo, hi = len(ends) // 4, 3 * len(ends) // 4
        interval = (ends[hi] - ends[lo]) / (hi - lo)
        self.record(f"full alphabets, {self.n} lanes requesting: {interval:.1f} cycles per "
                    f"table sustained (budget {RATE_BUDGET})")
        assert worst <= LATENCY_BUDGET, (f"huff dynamic: latency {worst} cycles over "
                                         f"{LATENCY_BUDGET}")
        assert worst_auto <= LATENCY_BUDGET, (f"huff auto: latency {worst_auto} cycles over "
                                              f"{LATENCY_BUDGET}")
        assert interval <= RATE_BUDGET, f"{interval:.1f} cycles per table over {RATE_BUDGET}"
