"""Write throughput of one data port with 200-cycle B latency.

One long stream at full beats, no gaps, AWREADY and WREADY high, B responses 200 cycles after
the last W beat. Printed: bytes per cycle from the first data handshake to the close, and W
beats per cycle on the bus. The specification's sustained rate is one beat (DATA_BYTES bytes)
per cycle while the port's bursts are drained; it is asserted (at least 95%) where the IDs a
data port may hold (OUTSTANDING - 1, one kept for the priority ports) cover the 200-cycle B
latency with 8-beat bursts; elsewhere the rate is printed only.
"""

import pyuvm

from axi_mem import TimingConfig
from wdma_base import WdmaBaseTest

LATENCY = 200


@pyuvm.test()
class WdmaThroughputTest(WdmaBaseTest):
    def timing(self):
        return TimingConfig(lat_min=0, lat_max=0, a_ready_prob=1.0, w_ready_prob=1.0,
                            b_gap_prob=0.0, b_lat_min=LATENCY, b_lat_max=LATENCY)

    async def body(self):
        env = self.env
        W = self.W
        a = env.agent
        a.data_gap = 0.0
        a.open_gap = 0.0
        a.sts_ready_prob = 1.0
        a.early_data_prob = 0.0
        port = next(p for p in range(self.N) if not env.is_priority(p))
        n = 8192 * W
        s = env.submit(env.new_stream(port, n, mode="full", offset=0, rng=self.rng))
        await env.wait_all([s], 200000, "throughput stream")
        t0 = s.beat_cycles[0][0]
        t1 = s.close_cycle
        rate = n / (t1 - t0 + 1)
        m = env.mem_model
        w_cycles = [b.last_w_cycle for b in s.window.bursts]
        bus = m.w_beats / max(max(w_cycles) - min(b.aw_cycle for b in s.window.bursts), 1)
        usable = env.outstanding - 1 if env.priority_mask else env.outstanding
        # An ID is held from its AW through 8 W beats and the B latency; the status pipeline
        # takes 3 more cycles after the B (specification) before the ID can serve again.
        id_busy = 1 + 8 + LATENCY + 3
        covered = usable * 8 >= id_busy
        self.record(f"one port, {n} bytes, B latency {LATENCY}: {rate:.2f} B/cycle "
                    f"({100 * rate / W:.1f}% of {W}), W bus {bus:.3f} beats/cycle, "
                    f"IDs usable {usable} ({'cover' if covered else 'do not cover'} the "
                    f"latency)")
        if covered:
            assert rate >= 0.95 * W, f"{rate:.2f} B/cycle below 95% of {W}"
