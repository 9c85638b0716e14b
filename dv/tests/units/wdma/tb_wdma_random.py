"""Random streams on all ports: lengths from 1 byte to 64 KiB and beyond, random capacities.

Lengths are drawn from a wide distribution (most short, some past 64 KiB); the capacity is
usually at least the length and sometimes below it; beats carry random byte counts including 0.
Open, data and status handshakes and the AXI side have random gaps, latency and backpressure.
Every status, the memory contents, the bursts and durability are checked per stream.
"""

import pyuvm

from wdma_base import WdmaBaseTest


@pyuvm.test()
class WdmaRandomTest(WdmaBaseTest):
    async def body(self):
        env = self.env
        rng = self.rng
        streams = []
        total = 0
        budget = 600000 if self.W == 32 else 300000
        while total < budget:
            port = rng.randrange(self.N)
            r = rng.random()
            if r < 0.5:
                n = rng.randint(1, 300)
            elif r < 0.85:
                n = rng.randint(301, 8192)
            elif r < 0.95:
                n = rng.randint(8193, 40000)
            else:
                n = rng.randint(65536, 70000)
            c = rng.random()
            if c < 0.7:
                cap = n + rng.randint(0, 64)
            elif c < 0.85:
                cap = n
            else:
                cap = rng.randint(0, n)
            streams.append(env.submit(env.new_stream(port, n, cap=cap, rng=rng)))
            total += n
        await env.wait_all(streams, 500000, "random streams")
        self.record(f"{len(streams)} streams, {total} bytes, "
                    f"{sum(1 for s in streams if s.overflow)} cut at capacity")
