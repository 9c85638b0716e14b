"""Abort while bursts are returning, abort of an idle port, abort with a command taken in the
abort cycle, abort of a command whose error is still to come; then the port runs normally.

Each round loads a port with long commands while the other ports keep traffic, waits until
beats are returning (memory latency 100 to 300 cycles keeps bursts outstanding), and pulses
abort. Checked (agent and scoreboard): beats handshaken up to the abort cycle are correct; from
the next cycle rsp_valid and cmd_ready stay low until idle rises; idle rises only after every
burst of the port has returned its rlast (memory model); no ID is reused before its last beat;
the commands given after the drain return correct data. Some rounds poison a beat near the
start of a command, so that an error beat is delivered before the abort or returns from memory
while the aborted port drains.
"""

import pyuvm
from cocotb.triggers import ClockCycles

from axi_mem import RESP_SLVERR, TimingConfig
from rdma_base import RdmaBaseTest


@pyuvm.test()
class RdmaAbortTest(RdmaBaseTest):
    def timing(self):
        return TimingConfig(lat_min=100, lat_max=300, a_ready_prob=0.9, r_gap_prob=0.1)

    async def abort_port(self, port, extra=None):
        """Abort the port (its unsent commands are withdrawn); extra is offered in the abort
        cycle. Returns the cycles until the port is idle again."""
        env = self.env
        a = env.agent
        st = a.ports[port]
        for c in st.queue:
            c.result = "unsent"
        st.queue.clear()
        if extra is not None:
            env.submit(extra)
        a.request_abort(port, with_cmd=extra is not None)
        start = env.clock.now()
        while st.abort_pending or st.draining or st.drained is None or st.drained < start:
            assert env.clock.now() - start < 20000, f"port {port} did not drain after abort"
            await ClockCycles(env.clock.clk, 4)
        return env.clock.now() - start

    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        a = env.agent
        background = []
        drains = []
        after = []
        aborted = 0
        for rnd in range(12):
            port = rnd % self.N
            other = (port + 1) % self.N
            background.append(env.submit(env.plain(other, rng.randint(1000, 20000), rng=rng)))
            victims = []
            for k in range(rng.randint(2, 4)):
                n = rng.randint(8000, 40000)
                addr = env.alloc(port, n, rng=rng)
                # rnd % 4 == 1: the first command fails early (its error beat is delivered and
                # its bursts drain while the abort comes); rnd % 4 == 3: a poisoned beat near
                # the start of the second command returns while the port drains.
                if (rnd % 4 == 1 and k == 0) or (rnd % 4 == 3 and k == 1):
                    base = addr + rng.randint(0, 4 * W)
                    base -= base % W
                    env.mem_model.add_poison(base, base + W, RESP_SLVERR)
                victims.append(env.submit(env.plain(port, n, addr=addr)))
            while victims[0].first_beat_cycle is None:
                await ClockCycles(env.clock.clk, 8)
            await ClockCycles(env.clock.clk, rng.randint(0, 200))
            if rnd % 3 == 2:
                # A command on offer in the abort cycle is taken and dropped with the rest.
                drains.append(await self.abort_port(port, extra=env.plain(port, 500, rng=rng)))
            else:
                drains.append(await self.abort_port(port))
            aborted += sum(1 for c in victims if c.aborted)
            # An abort of the now idle port, then normal commands.
            if rnd % 4 == 1:
                drains.append(await self.abort_port(port))
            for _ in range(3):
                after.append(env.submit(env.plain(port, rng.randint(1, 6000), rng=rng)))
        await env.wait_all(after + background, 400000, "commands after abort")
        bad = [c for c in after + background if c.result != "ok"]
        assert not bad, f"{len(bad)} commands after an abort failed: {bad[:3]}"
        assert aborted > 0, "no command was aborted while in flight"
        errs = len(env.mem_model.error_beats)
        self.record(f"{aborted} commands aborted in flight, drain cycles max {max(drains)} "
                    f"mean {sum(drains) / len(drains):.0f}, {len(after)} commands after aborts, "
                    f"{errs} error beats returned by the memory")
        assert errs > 0, "no error beat came back around an abort"
