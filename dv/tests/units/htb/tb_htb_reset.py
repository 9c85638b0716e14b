"""Reset under traffic: requests on every lane with backpressure, reset asserted at random
points (during histogram reads, table beats and header beats); the requests in flight are lost,
the builder's outputs are idle in reset, and the requests after the reset (a first block on
every lane) match the model."""

import pyuvm
from cocotb.triggers import RisingEdge

import htb_cases
from ampmodel.codes import Huff
from htb_base import HtbBaseTest
from htb_env import Timing


@pyuvm.test()
class HtbResetTest(HtbBaseTest):
    def timing(self):
        return Timing(res_stall=0.2, tbl_stall=0.2, hdr_stall=0.2, burst=3)

    async def body(self):
        env = self.env
        tb = self.cfg.tokbuf_depth
        for rnd in range(5):
            for k in range(3):
                for lane in range(self.n):
                    env.submit(lane, htb_cases.random_hist(self.rng, tb, 2000),
                               self.rng.choice((Huff.DYNAMIC, Huff.AUTO)), name=f"r{rnd}")
            for _ in range(self.rng.randint(50, 1500)):
                await RisingEdge(self.dut_clk())
            await env.reset_under_traffic(self.rng.randint(1, 6))
        for lane in range(self.n):
            env.submit(lane, htb_cases.full_alphabet(self.rng, tb), Huff.DYNAMIC, name="after")
        await env.wait_idle(300000, "after reset")
        assert env.lost > 0, "no request was in flight at a reset"
        assert sum(1 for r in env.completed if r.name == "after") == self.n

    def dut_clk(self):
        return self.env.dut.clk_i
