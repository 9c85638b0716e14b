"""Shared credit pool of the read DMA (read DMA page, "Parameters" and "Credits and
throughput"): every port has a reserved minimum PORT_MIN[p] and a cap PORT_CAP[p] of credits
(an ID with its eight reorder-buffer beats); the rest of OUTSTANDING is a pool shared by the
ports. Runs on the pool configurations of the bench (server minimums 4/2/2/2, caps
32/16/16/16; bring-up minimums 1/1/1/1, caps 4/4/2/2).

Memory latency is fixed (server 200 cycles, bring-up 40), bursts return in any order.

- Phase A, a stalled port holds at most its cap: port 0 gets long commands with rsp_ready held
  low. Asserted: its bursts outstanding (AR handshake to rlast, seen by the memory model; a
  lower bound of the credits it holds) reach its cap, which is above its minimum, so it took
  shared credits, and never pass it (checked on every AR by the memory model).
- Phase B, another port's returns are not blocked: while port 0 stays stalled at its cap, ports
  1.. stream long commands. Asserted: every command completes with the right data, and the
  ports' aggregate rate is at least 95 % of the rate their credits allow: min(DATA_BYTES,
  DATA_BYTES * 8 * C / (L + 8 + T)) with C = OUTSTANDING - PORT_CAP[0] (what port 0 leaves)
  and T the page's DMA pipeline (rdma_env.PIPE_T).
- Phase C, reserved minimums honoured: ports 0, 1 and 2 stalled together (they hold the whole
  pool between them), then port 3 streams. Asserted: port 3's bursts outstanding reach its
  minimum, and no more when the stalled ports' caps ask for the whole pool (both pool
  configurations), its commands complete with the right data, and its rate is at least 95 % of
  what its minimum allows, min(DATA_BYTES, DATA_BYTES * 8 * PORT_MIN[3] / (L + 8 + T)).
- On every AR (bench check): the ports' bursts above their minimums add up to at most the pool.

Then every port is released and all data checked.
"""

import pyuvm
from cocotb.triggers import ClockCycles

from axi_mem import TimingConfig
from rdma_base import RdmaBaseTest
from rdma_env import PIPE_T


@pyuvm.test()
class RdmaCreditTest(RdmaBaseTest):
    def timing(self):
        self.L = 200 if self.env.data_bytes == 32 else 40
        return TimingConfig(lat_min=self.L, lat_max=self.L, a_ready_prob=1.0, r_gap_prob=0.0,
                            reorder=True, interleave=True)

    def credit_rate(self, credits):
        return self.W * min(1.0, 8 * credits / (self.L + 8 + PIPE_T))

    async def stream(self, ports, window, warm):
        """Long commands on ``ports``; the rate of each over ``window`` cycles after ``warm``."""
        env = self.env
        rng = self.rng
        cmds = []
        per_port = (window + warm) * self.W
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
        await env.wait_all(cmds, 400000, f"streams of ports {ports}")
        assert all(c.result == "ok" for c in cmds), "a stream command failed"
        return rates

    async def stall(self, port, nbytes):
        env = self.env
        env.agent.ports[port].force_ready = 0
        return [env.submit(env.plain(port, nbytes // 2, rng=self.rng)) for _ in range(2)]

    async def body(self):
        env = self.env
        a = env.agent
        m = env.mem_model
        n = self.N
        mins = env.port_min
        caps = env.port_bursts
        assert env.pool > 0 and caps[0] > mins[0], (
            f"the credit test needs a pool and a cap above the minimum: minimums {mins}, caps "
            f"{caps}, pool {env.pool}")
        for p in range(n):
            a.ports[p].force_ready = 1
        a.cmd_gap = 0.0
        window = 8000 if self.W == 32 else 3000
        warm = self.L + 300
        big = 64 * 8 * self.W * max(caps)
        # Phase A
        held = await self.stall(0, big)
        await ClockCycles(env.clock.clk, 4 * self.L + 400)
        got0 = m.port_outstanding.get(0, 0)
        reached = m.port_max_outstanding.get(0, 0)
        self.record(f"phase A: stalled port 0 reached {reached} bursts outstanding ({got0} still "
                    f"on the bus; minimum {mins[0]}, cap {caps[0]}, pool {env.pool})")
        assert reached == caps[0], (f"stalled port 0 reached {reached} bursts outstanding, "
                                    f"expected its cap {caps[0]} (minimum {mins[0]})")
        # Phase B
        others = list(range(1, n))
        rates = await self.stream(others, window, warm)
        agg = sum(rates.values())
        allow = self.credit_rate(env.outstanding - caps[0])
        txt = ", ".join(f"port {p} {r:.2f}" for p, r in rates.items())
        self.record(f"phase B: port 0 stalled at its cap; ports 1..: {txt} B/cycle, aggregate "
                    f"{agg:.2f} (credits left {env.outstanding - caps[0]} allow {allow:.2f})")
        assert agg >= 0.95 * allow, (f"ports 1.. at {agg:.2f} B/cycle while port 0 stalls, "
                                     f"below 95 % of the {allow:.2f} their credits allow")
        # Phase C
        held += await self.stall(1, big)
        held += await self.stall(2, big)
        await ClockCycles(env.clock.clk, 4 * self.L + 400)
        before = m.port_max_outstanding.get(3, 0)
        m.port_max_outstanding[3] = 0
        rate3 = (await self.stream([3], window, warm))[3]
        got3 = m.port_max_outstanding.get(3, 0)
        m.port_max_outstanding[3] = max(before, got3)
        allow3 = self.credit_rate(mins[3])
        stalled = [m.port_max_outstanding.get(p, 0) for p in range(3)]
        self.record(f"phase C: ports 0..2 stalled (most bursts outstanding {stalled}); port 3 at "
                    f"{rate3:.2f} B/cycle with up to {got3} bursts (minimum {mins[3]}: "
                    f"{allow3:.2f} B/cycle); most shared credits seen in use "
                    f"{getattr(env, 'pool_max', 0)} of {env.pool}")
        assert got3 >= mins[3], f"port 3 had at most {got3} bursts, its minimum is {mins[3]}"
        # The stalled ports' caps ask for more shared credits than the pool has, so port 3 gets
        # its minimum and no shared credit.
        demand = sum(max(0, caps[p] - mins[p]) for p in range(3))
        if demand >= env.pool:
            assert got3 == mins[3], (f"port 3 had {got3} bursts while ports 0..2 hold the pool "
                                     f"(their caps ask {demand} of {env.pool} shared credits); "
                                     f"expected its minimum {mins[3]}")
        assert rate3 >= 0.95 * allow3, (f"port 3 at {rate3:.2f} B/cycle, below 95 % of the "
                                        f"{allow3:.2f} its minimum allows")
        for p in range(3):
            a.ports[p].force_ready = None
        await env.wait_all(held, 400000, "stalled ports")
        assert all(c.result == "ok" for c in held), "a stalled port's command failed"
