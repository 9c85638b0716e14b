"""Every destination alignment with short and long lengths, on all ports at once.

For each byte alignment 0 .. DATA_BYTES-1 (at a random word of the 8-word block) the test
writes streams of 1 byte, up to the end of the word, one past it, up to the end of the block,
one past it and a random short length, plus long streams up to 64 KiB and beyond at random
alignments. Beats carry random byte counts including 0; the AXI side has random latency and
backpressure. Each status is checked against the stream (bytes, no overflow, no error), the
memory against the stream's bytes, and the bursts against the block cuts.
"""

import pyuvm

from wdma_base import WdmaBaseTest


@pyuvm.test()
class WdmaAlignTest(WdmaBaseTest):
    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        block = 8 * W
        streams = []
        k = 0
        for a in range(W):
            offset = a + W * rng.randrange(8)
            lengths = [1, W - a, W - a + 1, block - offset, block - offset + 1,
                       rng.randint(2, 3 * block)]
            for n in lengths:
                port = k % self.N
                k += 1
                streams.append(env.submit(env.new_stream(port, n, offset=offset, rng=rng)))
        long_lengths = [65536 + W + 3, 65536, 4096, rng.randint(4097, 66000),
                        rng.randint(4097, 66000), rng.randint(20000, 40000)]
        for i, n in enumerate(long_lengths):
            port = i % 2
            streams.append(env.submit(env.new_stream(port, n, rng=rng)))
        await env.wait_all(streams, 400000, "alignment streams")
        self.record(f"{len(streams)} streams, {sum(len(s.data) for s in streams)} bytes")
