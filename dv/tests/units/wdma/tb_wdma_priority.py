"""Priority ports under a long data stream: bounded burst latency, durable status.

Ports 0 and 1 (data) write long streams at full rate while the priority ports write a 64-byte
completion record and then, after the record's status (durable), a 4-byte MSI, over and over,
as the queue manager does. AWREADY and WREADY stay high so the latency bound of the
specification is a number: once a priority burst is closed it waits for at most one burst of
each other priority port (none here: record and MSI never overlap), for the W queue to free
one entry (one burst of at most 8 beats leaving for W), and never behind a second data burst.
Bound checked per priority burst, from the data handshake that closes it to its AW handshake:
MIN_AW_LATENCY + 8 cycles, plus one cycle for an AW register already loaded with a data burst.
Also checked: at most one data-port AW between the earliest grant of the priority burst
(MIN_AW_LATENCY after its close) and its own AW. The specification lets a priority burst wait
for a B response when the priority ports themselves hold the free IDs: a burst closed while an
earlier priority burst is still outstanding (a record that spans two blocks) is exempt from the
bound and reported apart. Printed: latencies and the data rate.
"""

import pyuvm
from cocotb.triggers import ClockCycles

from axi_mem import TimingConfig
from wdma_base import WdmaBaseTest
from wdma_env import MIN_AW_LATENCY, expected_bursts


def burst_close_cycles(s, data_bytes):
    """(AWADDR, cycle of the data handshake that closes the burst) for each burst of s."""
    block = 8 * data_bytes
    out = []
    for base, _, lo, hi in expected_bursts(s.addr, s.written, data_bytes):
        need = hi - s.addr
        close = s.close_cycle
        if hi % block == 0:
            for cyc, given in s.beat_cycles:
                if min(given, s.cap) >= need:
                    close = cyc
                    break
        out.append((base, close))
    return out


@pyuvm.test()
class WdmaPriorityTest(WdmaBaseTest):
    def timing(self):
        return TimingConfig(lat_min=0, lat_max=0, a_ready_prob=1.0, w_ready_prob=1.0,
                            b_gap_prob=0.0, b_lat_min=10, b_lat_max=60)

    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        a = env.agent
        a.open_gap = 0.0
        a.data_gap = 0.0
        a.sts_ready_prob = 1.0
        a.early_data_prob = 0.0
        prio = [p for p in range(self.N) if env.is_priority(p)]
        data = [p for p in range(self.N) if not env.is_priority(p)]
        assert len(prio) >= 2 and data, "needs two priority ports and a data port"
        rec_port, msi_port = prio[0], prio[1]
        per_stream = 32768 if W == 32 else 16384
        data_streams = []
        for p in data:
            for _ in range(4):
                data_streams.append(env.submit(env.new_stream(p, per_stream, mode="full",
                                                              rng=rng)))
        await ClockCycles(env.clock.clk, 200)
        prio_streams = []
        while any(s.status is None for s in data_streams):
            off = 0 if rng.random() < 0.5 else rng.randrange(8 * W)
            rec = env.submit(env.new_stream(rec_port, 64, mode="full", offset=off, rng=rng,
                                            name="record"))
            await env.wait_all([rec], 20000, "record")
            msi = env.submit(env.new_stream(msi_port, 4, mode="full",
                                            offset=4 * rng.randrange(2 * W), rng=rng,
                                            name="msi"))
            await env.wait_all([msi], 20000, "msi")
            prio_streams += [rec, msi]
            await ClockCycles(env.clock.clk, rng.randint(20, 100))
        await env.wait_all(data_streams, 400000, "data streams")
        m = env.mem_model
        data_aw = sorted(c for c, _, _, _, port in m.aw_log if port in data)
        bound = MIN_AW_LATENCY + 8 + 1
        prio_bursts = [b for b in m.burst_list if b.port in prio]
        lat = []
        exempt = []
        bad = []
        for s in prio_streams:
            by_addr = {b.addr: b for b in s.window.bursts}
            for base, close in burst_close_cycles(s, W):
                b = by_addr.get(base)
                if b is None:
                    bad.append(f"{s.name} burst {base:#x} missing")
                    continue
                L = b.aw_cycle - close
                if any(o is not b and o.aw_cycle < b.aw_cycle and
                       (o.b_cycle is None or o.b_cycle > close) for o in prio_bursts):
                    exempt.append(L)
                    continue
                lat.append(L)
                ahead = sum(1 for c in data_aw if close + MIN_AW_LATENCY <= c < b.aw_cycle)
                if L > bound:
                    bad.append(f"{s.name} burst {base:#x}: AW {L} cycles after its close "
                               f"(bound {bound})")
                if ahead > 1:
                    bad.append(f"{s.name} burst {base:#x}: {ahead} data bursts issued ahead")
        durable = [s.sts_cycle - s.close_cycle for s in prio_streams]
        t0 = min(s.beat_cycles[0][0] for s in data_streams)
        t1 = max(s.close_cycle for s in data_streams)
        rate = sum(len(s.data) for s in data_streams) / max(t1 - t0, 1)
        ex = f"max {max(exempt)}" if exempt else "none"
        self.record(f"priority bursts {len(lat)}: close->AW max {max(lat)} mean "
                    f"{sum(lat) / len(lat):.1f} cycles (bound {bound}); {len(exempt)} closed "
                    f"behind another priority burst: {ex}; close->status of "
                    f"priority streams max {max(durable)} mean "
                    f"{sum(durable) / len(durable):.1f}; data ports {rate:.2f} B/cycle")
        assert not bad, f"{len(bad)} priority latency failures: " + "; ".join(bad[:6])
