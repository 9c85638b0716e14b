"""SLVERR and DECERR mid-command: the port's stream ends with the error beat.

Poisoned beats inside plain commands, inside gather entries and inside gather lists return
SLVERR or DECERR. Each failing command must return floor(B / DATA_BYTES) full beats of correct
data (B = its bytes before the failing beat in stream order), then one error beat with the
failing response; the next commands of the port and the commands of the other ports must be
unaffected; IDs are reused only after their last beat (memory model). Two poisoned beats in one
command check that the first in stream order decides the response.
"""

import pyuvm

from axi_mem import RESP_DECERR, RESP_SLVERR
from rdma_base import RdmaBaseTest


@pyuvm.test()
class RdmaErrorTest(RdmaBaseTest):
    def poison_beat(self, addr, resp):
        W = self.W
        base = addr - addr % W
        self.env.mem_model.add_poison(base, base + W, resp)

    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        cmds = []
        failing = []
        for i in range(40):
            port = i % self.N
            resp = RESP_SLVERR if i % 2 else RESP_DECERR
            kind = i % 5
            if kind in (0, 1):
                n = rng.randint(2 * W, 20000)
                addr = env.alloc(port, n, rng=rng)
                self.poison_beat(addr + rng.randint(0, n - 1), resp)
                if kind == 1:
                    self.poison_beat(addr + rng.randint(0, n - 1), resp ^ 1)
                c = env.plain(port, n, addr=addr)
            elif kind == 2:
                ents = [(env.alloc(port, 700, rng=rng), rng.randint(1, 700)) for _ in range(6)]
                a, m = ents[rng.randint(1, 4)]
                self.poison_beat(a + rng.randint(0, m - 1), resp)
                c = env.gather(port, ents, rng=rng)
            elif kind == 3:
                ents = [(env.alloc(port, 300, rng=rng), rng.randint(0, 300)) for _ in range(8)]
                ents[5] = (ents[5][0], 50)
                c = env.gather(port, ents, rng=rng)
                self.poison_beat(c.addr + 16 * 5, resp)
                c = env.gather(port, ents, list_addr=c.addr)
            else:
                c = env.plain(port, rng.randint(1, 9000), rng=rng)
            if c.err is not None:
                failing.append(c)
            cmds.append(env.submit(c))
            for _ in range(rng.randint(0, 2)):
                cmds.append(env.submit(env.plain(port, rng.randint(1, 5000), rng=rng)))
        await env.wait_all(cmds, 400000, "error commands")
        bad = [c for c in failing if c.result != "err"]
        assert not bad, f"{len(bad)} failing commands did not end with an error beat"
        clean = [c for c in cmds if c.err is None]
        assert all(c.result == "ok" for c in clean), "a command without error did not complete"
        m = env.mem_model
        self.record(f"{len(cmds)} commands, {len(failing)} failing, {len(m.error_beats)} error "
                    f"beats returned by the memory")
