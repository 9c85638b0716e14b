"""Reset under traffic: commands on every port, reset asserted mid-flight, then normal traffic.

Three rounds: random commands (plain and gather) run on all ports with random latency and
backpressure; after a random delay, reset is asserted for 10 cycles while bursts are in flight
(the memory model is reset with the DUT). After reset every port must be idle with cmd_ready
high and no return beat within a few cycles, and the commands given afterwards must return
correct data.
"""

import pyuvm
from cocotb.triggers import ClockCycles

from rdma_base import RdmaBaseTest


@pyuvm.test()
class RdmaResetTest(RdmaBaseTest):
    async def body(self):
        env = self.env
        rng = self.rng
        full = (1 << self.N) - 1
        after = []
        interrupted = 0
        for rnd in range(3):
            cmds = []
            for p in range(self.N):
                for _ in range(3):
                    if rng.random() < 0.3:
                        ents = [(env.alloc(p, 500, rng=rng), rng.randint(0, 500))
                                for _ in range(rng.randint(1, 6))]
                        cmds.append(env.submit(env.gather(p, ents, rng=rng)))
                    else:
                        cmds.append(env.submit(env.plain(p, rng.randint(1, 30000), rng=rng)))
            await ClockCycles(env.clock.clk, rng.randint(100, 1500))
            await env.reset_under_traffic(10)
            interrupted += sum(1 for c in cmds if c.result == "reset")
            await ClockCycles(env.clock.clk, 4)
            dut = env.dut
            idle = int(dut.idle_o.value)
            ready = int(dut.cmd_ready_o.value)
            rv = int(dut.rsp_valid_o.value)
            assert idle == full and ready == full and rv == 0, (
                f"after reset: idle {idle:#x} cmd_ready {ready:#x} rsp_valid {rv:#x}")
            for p in range(self.N):
                for _ in range(2):
                    after.append(env.submit(env.plain(p, rng.randint(1, 8000), rng=rng)))
            await env.wait_all(after, 200000, "commands after reset")
        bad = [c for c in after if c.result != "ok"]
        assert not bad, f"{len(bad)} commands after reset failed"
        assert interrupted > 0, "no command was in flight at a reset"
        self.record(f"3 resets, {interrupted} commands interrupted, {len(after)} commands after")
