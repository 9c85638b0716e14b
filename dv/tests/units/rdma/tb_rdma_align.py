"""Every start alignment, lengths around beat, block and 4 KiB boundaries, zero-length commands.

For each start offset 0 .. DATA_BYTES-1 the test reads 1 byte, up to the end of the beat, one
past it, up to the end of the 8-beat block, one past it, and a length that crosses a 4 KiB page
from a start just below it; zero-length commands are mixed in (one beat, nbytes 0, last, no
memory read). Commands go to all ports, several queued per port.
"""

import pyuvm

from rdma_base import RdmaBaseTest


@pyuvm.test()
class RdmaAlignTest(RdmaBaseTest):
    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        block = 8 * W
        cmds = []
        k = 0
        for a in range(W):
            lengths = [1, W - a, W - a + 1, block - a, block - a + 1, rng.randint(2, 4 * block),
                       0]
            for n in lengths:
                port = k % self.N
                k += 1
                cmds.append(env.submit(env.plain(port, n, align=a, rng=rng)))
            # Across a 4 KiB page: start a few beats below the page end at offset a.
            port = k % self.N
            k += 1
            cur = env.cursor[port]
            page_end = (cur // 4096 + 1) * 4096
            addr = page_end - W * rng.randint(1, 12) + a
            env.cursor[port] = addr + 5000
            cmds.append(env.submit(env.plain(port, rng.randint(W + 1, 4500), addr=addr)))
        await env.wait_all(cmds, 300000, "alignment commands")
        self.record(f"{len(cmds)} commands, {sum(c.length for c in cmds)} bytes")
