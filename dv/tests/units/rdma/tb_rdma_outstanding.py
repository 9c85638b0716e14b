"""Outstanding limit: every port at its share, the total at OUTSTANDING, never above.

All ports read long commands with a long fixed memory latency (server 400 cycles, bring-up
100), so each port fills its share of bursts and the total reaches the sum of shares, which is
OUTSTANDING in both configurations. Cover points (counted, printed, and required by this
test): total outstanding reaches OUTSTANDING; each port reaches its share. Checks (memory
model): never more than OUTSTANDING bursts, never more than a port's share, unique IDs.
"""

import pyuvm

from axi_mem import TimingConfig
from rdma_base import RdmaBaseTest


@pyuvm.test()
class RdmaOutstandingTest(RdmaBaseTest):
    def timing(self):
        lat = 400 if self.env.data_bytes == 32 else 100
        return TimingConfig(lat_min=lat, lat_max=lat + 30, a_ready_prob=1.0, r_gap_prob=0.05)

    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        cmds = []
        for p in range(self.N):
            n = 8 * W * env.port_bursts[p] * 4
            for _ in range(2):
                cmds.append(env.submit(env.plain(p, n, rng=rng)))
        await env.wait_all(cmds, 400000, "outstanding commands")
        m = env.mem_model
        self.record(f"total outstanding reached {m.outstanding_limit} {m.times_limit_reached} "
                    f"times ({m.cycles_at_limit} cycles); port at share counts "
                    f"{dict(sorted(m.port_times_at_share.items()))}, shares {env.port_bursts}")
        assert m.times_limit_reached > 0, "cover point missed: OUTSTANDING never reached"
        missed = [p for p in range(self.N) if not m.port_times_at_share.get(p)]
        assert not missed, f"cover point missed: ports {missed} never reached their share"
