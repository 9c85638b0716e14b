"""Throughput of one port: 200-cycle memory latency, then 8-cycle latency.

Port 0 (the largest share) reads one long command with rsp_ready high, no R gaps, ARREADY
high, and the memory returning bursts in the order of their AR (a fixed-latency memory; the
out-of-order return of the other tests makes the head of a port's stream wait, which no
one-beat-per-cycle output can win back). Printed: bytes per cycle from the first to the last
beat, and from the command handshake. The specification gives full rate when 8 * PORT_BURSTS[p] >= L + 8 + T (T about 14); where the
share covers the latency, at least 95% of DATA_BYTES per cycle is asserted (the server port
with 32 bursts at 200 cycles; both configurations at 8 cycles). Elsewhere the rate is printed.
"""

import pyuvm

from axi_mem import TimingConfig
from rdma_base import RdmaBaseTest
from rdma_env import PIPE_T


@pyuvm.test()
class RdmaThroughputTest(RdmaBaseTest):
    def timing(self):
        return TimingConfig(lat_min=200, lat_max=200, a_ready_prob=1.0, r_gap_prob=0.0,
                            reorder=False, interleave=False)

    async def measure(self, latency, nbytes):
        env = self.env
        W = self.W
        env.mem_model.latency_override = lambda b: latency
        c = env.submit(env.plain(0, nbytes, align=0, rng=self.rng))
        await env.wait_all([c], 400000, "throughput command")
        assert c.result == "ok"
        beats = (nbytes + W - 1) // W
        rate = nbytes / (c.done_cycle - c.first_beat_cycle + 1)
        total = nbytes / (c.done_cycle - c.accept_cycle + 1)
        covered = 8 * env.port_bursts[0] >= latency + 8 + PIPE_T
        self.record(f"latency {latency}, share {env.port_bursts[0]} bursts, {nbytes} bytes: "
                    f"{rate:.2f} B/cycle first to last beat ({100 * rate / W:.1f}% of {W}), "
                    f"{total:.2f} B/cycle from the command; share "
                    f"{'covers' if covered else 'does not cover'} the latency")
        if covered:
            assert rate >= 0.95 * W, f"{rate:.2f} B/cycle below 95% of {W} at latency {latency}"
        return rate

    async def body(self):
        W = self.W
        self.env.agent.ports[0].force_ready = 1
        self.env.agent.cmd_gap = 0.0
        await self.measure(200, 8192 * W)
        await self.measure(8, 2048 * W)
