"""Random commands on all ports at once, from 1 byte to 1 MiB, several queued per port.

Lengths are heavy-tailed (most short, some long, one 1 MiB command on port 0); start addresses
have random alignment, some sit just below a 4 KiB page or a 4 GiB boundary. The memory model
returns bursts out of order across IDs with interleaved beats, random latency and R gaps, and
random ARREADY; rsp_ready has random backpressure. Every beat is checked against the memory.
"""

import pyuvm

from rdma_base import RdmaBaseTest


@pyuvm.test()
class RdmaRandomTest(RdmaBaseTest):
    async def body(self):
        env = self.env
        rng = self.rng
        cmds = []
        big = 1 << 20
        cmds.append(env.submit(env.plain(0, big, rng=rng, name="1MiB")))
        total = big
        budget = (3 << 20) if self.W == 32 else (3 << 19)
        k = 0
        while total < budget:
            port = rng.randrange(self.N)
            r = rng.random()
            if r < 0.45:
                n = rng.randint(1, 300)
            elif r < 0.85:
                n = rng.randint(301, 8192)
            elif r < 0.97:
                n = rng.randint(8193, 65536)
            else:
                n = rng.randint(65537, 300000)
            k += 1
            if k % 17 == 0:
                env.jump(port, (1 << 32) - rng.randint(1, 2 * n + 64))
            elif k % 5 == 0:
                env.jump(port, env.cursor[port] - env.region_base(port) + 4096 -
                         (env.cursor[port] % 4096) - rng.randint(1, 64))
            cmds.append(env.submit(env.plain(port, n, rng=rng)))
            total += n
        await env.wait_all(cmds, 800000, "random commands")
        self.record(f"{len(cmds)} commands, {total} bytes")
