"""Reset under traffic: the lane is reset at random points in the middle of segments (input
half given, tokens half taken, under stalls); the segments after each reset must give exactly
the model's tokens and drop counts (no state, hash entry or history left from before)."""

import pyuvm
from cocotb.triggers import ClockCycles

import casegen
from mlane_base import MlaneBaseTest
from mlane_env import Segment, Timing


@pyuvm.test()
class MlaneResetTest(MlaneBaseTest):
    def timing(self):
        return Timing(in_gap=0.1, tok_stall=0.2, burst=3)

    async def body(self):
        env = self.env
        rng = self.rng
        # The same data before and after each reset: entries left in the hash table would give
        # matches the model does not have.
        data = casegen.text(21, 6000)
        for k in range(6):
            env.submit(Segment(data, k % 2, name=f"before{k}"))
            await ClockCycles(self.env.dut.clk_i, rng.randint(5, 600))
            lost = await env.reset_under_traffic(rng.randint(1, 8))
            self.record(f"reset {k}: {len(lost)} segments in flight dropped")
            await self.run_segments([Segment(data, k % 2, name=f"after{k}"),
                                     Segment(casegen.runs(k, 3000), (k + 1) % 2,
                                             name=f"after_runs{k}")], "after reset")
            if env.violations:
                break
