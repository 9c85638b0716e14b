"""Credit isolation: a port that stops taking data does not slow the other ports.

Memory latency is fixed (server 300 cycles, bring-up 40) so that the other ports' shares, not
the bus, bound their rates (sum of 8 * PORT_BURSTS[p] / (L + 8 + T) below one beat per cycle,
T the specification's DMA pipeline of about 14 cycles). Phase A: ports 1.. stream long commands,
port 0 idle; phase B: port 0 holds long commands with rsp_ready low (it fills its own share)
while ports 1.. stream again. Printed: each port's rate in both phases and the rate its share
gives. Asserted per port in phase B: at least 95% of its phase A rate and at least 95% of the
share rate. Then port 0 is released and its data checked.
"""

import pyuvm
from cocotb.triggers import ClockCycles

from axi_mem import TimingConfig
from rdma_base import RdmaBaseTest
from rdma_env import PIPE_T


@pyuvm.test()
class RdmaIsolationTest(RdmaBaseTest):
    def timing(self):
        self.L = 300 if self.env.data_bytes == 32 else 40
        return TimingConfig(lat_min=self.L, lat_max=self.L, a_ready_prob=1.0, r_gap_prob=0.0,
                            reorder=True, interleave=True)

    async def phase(self, ports, window, warm):
        env = self.env
        rng = self.rng
        W = self.W
        cmds = []
        per_port = 3 * (window + warm) * W // 4
        for p in ports:
            for _ in range(4):
                cmds.append(env.submit(env.plain(p, per_port // 4, rng=rng)))
        await ClockCycles(env.clock.clk, warm)
        t0 = env.clock.now()
        b0 = env.agent.delivered()
        await ClockCycles(env.clock.clk, window)
        t1 = env.clock.now()
        b1 = env.agent.delivered()
        rates = {p: (b1[p] - b0[p]) / (t1 - t0) for p in ports}
        await env.wait_all(cmds, 400000, "isolation commands")
        for p in ports:
            assert all(c.result == "ok" for c in cmds if c.port == p)
        return rates

    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        a = env.agent
        others = list(range(1, self.N))
        for p in range(self.N):
            a.ports[p].force_ready = 1
        a.cmd_gap = 0.0
        L = self.L
        share = {p: W * min(1.0, 8 * env.port_bursts[p] / (L + 8 + PIPE_T)) for p in others}
        assert sum(share.values()) <= W, "latency too short: the bus would bound the rates"
        # A port's bursts return in groups of its share once per round trip; the window spans
        # enough round trips that one group more or less moves the rate by under 2%.
        window = 16000 if W == 32 else 5000
        warm = L + 200
        rate_a = await self.phase(others, window, warm)
        # Phase B: port 0 stalled with its share full.
        a.ports[0].force_ready = 0
        stalled = [env.submit(env.plain(0, 60000, rng=rng)) for _ in range(3)]
        rate_b = await self.phase(others, window, warm)
        m = env.mem_model
        held = m.port_max_outstanding.get(0, 0)
        a.ports[0].force_ready = None
        await env.wait_all(stalled, 200000, "stalled port")
        assert all(c.result == "ok" for c in stalled)
        txt = ", ".join(f"port {p}: {rate_a[p]:.2f} -> {rate_b[p]:.2f} B/cycle (share "
                        f"{env.port_bursts[p]} bursts: {share[p]:.2f})" for p in others)
        self.record(f"latency {L}; port 0 stalled holding up to {held} bursts (share "
                    f"{env.port_bursts[0]}); {txt}")
        bad = [p for p in others if rate_b[p] < 0.95 * rate_a[p] or
               rate_b[p] < 0.95 * share[p]]
        assert not bad, f"ports {bad} lost rate while port 0 was stalled: {txt}"
