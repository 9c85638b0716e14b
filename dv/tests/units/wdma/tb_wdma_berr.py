"""B errors mid-stream: SLVERR and DECERR on bursts inside streams, then clean streams.

A poisoned byte inside a stream makes the burst that writes it return SLVERR or DECERR. The
status must carry sts_err with the first failing response in B arrival order, the stream's
other bursts must still be written, and the next streams of the same port and of the other
ports must be unaffected. Streams with two poisoned bursts of different responses check the
arrival order rule.
"""

import pyuvm

from axi_mem import RESP_DECERR, RESP_SLVERR
from wdma_base import WdmaBaseTest


@pyuvm.test()
class WdmaBerrTest(WdmaBaseTest):
    async def body(self):
        env = self.env
        rng = self.rng
        m = env.mem_model
        streams = []
        n_err = 0
        for i in range(24):
            port = i % self.N
            n = rng.randint(600, 12000)
            s = env.new_stream(port, n, cap=n + rng.randint(0, 100), rng=rng)
            kind = i % 4
            if kind in (0, 1):
                pos = rng.randint(n // 4, 3 * n // 4)
                resp = RESP_SLVERR if kind == 0 else RESP_DECERR
                m.add_poison(s.addr + pos, s.addr + pos + 1, resp)
                n_err += 1
            elif kind == 2:
                p1 = rng.randint(0, n // 3)
                p2 = rng.randint(2 * n // 3, n - 1)
                m.add_poison(s.addr + p1, s.addr + p1 + 1, RESP_SLVERR)
                m.add_poison(s.addr + p2, s.addr + p2 + 1, RESP_DECERR)
                n_err += 1
            streams.append(env.submit(s))
        await env.wait_all(streams, 300000, "error streams")
        got = sum(1 for s in streams if s.status[2])
        assert got == n_err, f"{got} streams reported an error, {n_err} were poisoned"
        self.record(f"{len(streams)} streams, {n_err} with B errors, "
                    f"{sum(1 for b in m.b_log if b[2] >= 2)} error responses")
