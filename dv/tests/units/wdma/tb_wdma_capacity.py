"""Capacity cut: exactly at the capacity, one byte over, far over, capacity 0, empty streams.

Each stream is checked for sts_bytes = min(bytes given, capacity), sts_overflow only when bytes
were dropped, nothing written at or beyond addr + capacity, and dat_full high from the cycle
after the beat that fills the capacity (after the open for capacity 0) until the close. Cases
are repeated for unaligned addresses, capacities ending inside a word and on a block boundary,
full and random beat sizes.
"""

import pyuvm

from wdma_base import WdmaBaseTest


@pyuvm.test()
class WdmaCapacityTest(WdmaBaseTest):
    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        block = 8 * W
        streams = []
        cases = []
        for _ in range(3):
            cap = rng.randint(1, 3 * block)
            cases += [(cap, cap), (cap, cap + 1), (cap, cap + 5000), (cap, cap + W),
                      (cap, cap - 1 if cap > 1 else 0)]
        cases += [(0, 0), (0, 1), (0, 100), (64, 0), (1, 1), (1, 2), (W, W + 1),
                  (block, block + 1), (4096, 4096 + 3 * block)]
        # Capacity ending on a block boundary, and ending inside a word.
        for _ in range(2):
            off = rng.randrange(block)
            cases.append((block - off + block * rng.randint(0, 3), 2 * block + 17))
            cases.append((rng.randint(1, 4) * W + rng.randint(1, W - 1), 4 * block))
        k = 0
        for cap, n in cases:
            for mode in ("full", "random"):
                port = k % self.N
                k += 1
                s = env.new_stream(port, n, cap=cap, mode=mode, rng=rng,
                                   name=f"cap{cap}-n{n}-{mode}")
                streams.append(env.submit(s))
        await env.wait_all(streams, 300000, "capacity streams")
        self.record(f"{len(streams)} streams, {sum(1 for s in streams if s.overflow)} "
                    f"overflowed")
