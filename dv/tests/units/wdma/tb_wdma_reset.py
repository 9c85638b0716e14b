"""Reset under traffic: streams on every port, reset asserted mid-stream, then normal streams.

Three rounds: random streams run on all ports with random latency and backpressure; after a
random delay, reset is asserted for 10 cycles while bursts are in flight (the memory model is
reset with the DUT and forgets the interrupted streams' windows, so any later write into them
is flagged). After reset every port must have open_ready high, dat_full and sts_valid low
within a few cycles, and the streams given afterwards must be written and reported correctly.
"""

import pyuvm
from cocotb.triggers import ClockCycles

from wdma_base import WdmaBaseTest


@pyuvm.test()
class WdmaResetTest(WdmaBaseTest):
    async def body(self):
        env = self.env
        rng = self.rng
        full = (1 << self.N) - 1
        after = []
        interrupted = 0
        for rnd in range(3):
            streams = []
            for p in range(self.N):
                for _ in range(2):
                    n = rng.randint(1, 20000)
                    streams.append(env.submit(env.new_stream(p, n, cap=n + 10, rng=rng)))
            await ClockCycles(env.clock.clk, rng.randint(100, 1500))
            await env.reset_under_traffic(10)
            interrupted += sum(1 for s in streams if s.status == "reset")
            await ClockCycles(env.clock.clk, 4)
            dut = env.dut
            o_rdy = int(dut.open_ready_o.value)
            d_full = int(dut.dat_full_o.value)
            s_val = int(dut.sts_valid_o.value)
            assert o_rdy == full and d_full == 0 and s_val == 0, (
                f"after reset: open_ready {o_rdy:#x} dat_full {d_full:#x} sts_valid {s_val:#x}")
            for p in range(self.N):
                for _ in range(2):
                    after.append(env.submit(env.new_stream(p, rng.randint(1, 6000), rng=rng)))
            await env.wait_all(after, 200000, "streams after reset")
        assert interrupted > 0, "no stream was in flight at a reset"
        self.record(f"3 resets, {interrupted} streams interrupted, {len(after)} streams after")
