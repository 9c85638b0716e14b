"""Outstanding limit: long B latency with data streams and priority records.

With B responses 300 cycles late (server; 80 in bring-up) the data ports fill every ID they
may take; the priority records then take the reserved ID. Cover point: the outstanding count
reaches OUTSTANDING (counted and printed; the test fails if it is never reached). Checks: the
count never exceeds OUTSTANDING (memory model), a data-port grant never takes the last free ID
(final checks), every stream completes with correct data.
"""

import pyuvm
from cocotb.triggers import ClockCycles

from axi_mem import TimingConfig
from wdma_base import WdmaBaseTest


@pyuvm.test()
class WdmaOutstandingTest(WdmaBaseTest):
    def timing(self):
        lat = 300 if self.env.data_bytes == 32 else 80
        return TimingConfig(lat_min=0, lat_max=0, a_ready_prob=0.9, w_ready_prob=0.95,
                            b_gap_prob=0.0, b_lat_min=lat, b_lat_max=lat + 20)

    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        a = env.agent
        a.data_gap = 0.0
        a.open_gap = 0.0
        prio = [p for p in range(self.N) if env.is_priority(p)]
        data = [p for p in range(self.N) if not env.is_priority(p)]
        data_streams = []
        for p in data:
            for _ in range(3):
                data_streams.append(env.submit(env.new_stream(p, 40 * 8 * W, mode="full",
                                                              rng=rng)))
        prio_streams = []
        i = 0
        while any(s.status is None for s in data_streams):
            await ClockCycles(env.clock.clk, rng.randint(30, 120))
            p = prio[i % len(prio)]
            i += 1
            s = env.submit(env.new_stream(p, 64 if i % 2 else 4, mode="full", rng=rng,
                                          offset=0))
            prio_streams.append(s)
            await env.wait_all([s], 20000, "priority stream")
        await env.wait_all(data_streams + prio_streams, 400000, "streams")
        m = env.mem_model
        self.record(f"outstanding limit {m.outstanding_limit} reached {m.times_limit_reached} "
                    f"times, {m.cycles_at_limit} cycles at the limit, max {m.max_outstanding}")
        assert m.times_limit_reached > 0, "cover point missed: outstanding limit never reached"
