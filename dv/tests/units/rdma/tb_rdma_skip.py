"""cmd_skip on plain and gather commands (read DMA page, "Commands" and "Gather").

The returned stream starts cmd_skip bytes into the source: plain commands return the bytes
cmd_addr + skip .. cmd_addr + skip + len - 1; gather commands the concatenation of the entries
from byte skip on, where entries wholly inside the skip are passed over without reading their
data and the entry holding the skip's end is read from that byte. Expected bytes come from the
bench's memory; every AR must read beats holding bytes of the command's returned range (the
skipped entries' data and the skipped head of a plain source are outside it, so reading them is a
violation).

Plain: skips of 0, 1, one beat less one, one beat, across a 4 KiB page, larger than the length,
with lengths 0 to several KiB at random alignments. Gather: a skip inside the first entry, a
skip over several entries (zero-length ones among them) ending inside an entry and exactly at an
entry boundary, a skip that leaves the last byte only, and lengths shorter than what is left.
Errors: a poisoned beat wholly inside a plain command's skipped head is not read (no error); a
poisoned beat holding the first returned byte fails the command with no data before the error
beat; a gather list whose entries end before skip + len gives SLVERR; an entry with address bits
63..48 set inside the skip gives DECERR when the walk reaches it, with no data returned.
Plain commands without skip are mixed in on the same ports.
"""

import pyuvm

from axi_mem import RESP_DECERR, RESP_SLVERR
from rdma_base import RdmaBaseTest


@pyuvm.test()
class RdmaSkipTest(RdmaBaseTest):
    async def body(self):
        env = self.env
        rng = self.rng
        W = self.W
        cmds = []
        skips = [0, 1, W - 1, W, 3 * W + 5, 4096 + 7, 9000]
        for i in range(40):
            port = i % self.N
            skip = skips[i % len(skips)] if i < 28 else rng.randrange(0, 3 * 4096)
            length = rng.choice((0, 1, W - 1, W, W + 1, rng.randint(1, 6000)))
            cmds.append(env.submit(env.plain(port, length, skip=skip, rng=rng,
                                             name=f"plain skip {skip} len {length}")))
            if i % 4 == 0:
                cmds.append(env.submit(env.plain(port, rng.randint(1, 2000), rng=rng)))
        for i in range(24):
            port = i % self.N
            ents = []
            for _ in range(rng.randint(2, 12)):
                n = 0 if rng.random() < 0.2 else rng.randint(1, 5 * W)
                ents.append((env.alloc(port, max(n, 1), rng=rng), n))
            total = sum(n for _, n in ents)
            if total < 2:
                ents.append((env.alloc(port, 300, rng=rng), 300))
                total += 300
            kind = i % 4
            if kind == 0:  # inside the first non-empty entry
                first = next(n for _, n in ents if n)
                skip = rng.randrange(0, first)
            elif kind == 1:  # exactly at an entry boundary
                cuts = [0]
                for _, n in ents:
                    cuts.append(cuts[-1] + n)
                skip = rng.choice([c for c in cuts if c < total])
            elif kind == 2:  # only the last byte left
                skip = total - 1
            else:
                skip = rng.randrange(0, total)
            left = total - skip
            length = left if i % 3 else rng.randint(1, left)
            cmds.append(env.submit(env.gather(port, ents, length, skip=skip, rng=rng,
                                              name=f"gather skip {skip} len {length}")))
        # Errors and poison.
        errs = []
        a = env.alloc(0, 4 * 4096, align=0, rng=rng)
        env.mem_model.add_poison(a + W, a + 2 * W, RESP_SLVERR)  # beat 1, inside the skip
        c = env.plain(0, 3000, addr=a, skip=3 * W, name="poison in the skip")
        assert c.err is None
        cmds.append(env.submit(c))
        b = env.alloc(1, 4 * 4096, align=0, rng=rng)
        env.mem_model.add_poison(b + 2 * W, b + 3 * W, RESP_DECERR)
        c = env.plain(1, 2000, addr=b, skip=2 * W + 3, name="poison at the first byte")
        assert c.err == (0, RESP_DECERR), c.err
        errs.append(c)
        ents = [(env.alloc(2, 100, rng=rng), 100) for _ in range(3)]
        errs.append(env.gather(2, ents, 100, skip=250, rng=rng, name="entries end early"))
        assert errs[-1].err == (50, RESP_SLVERR), errs[-1].err
        raw = [(env.alloc(3, 64, rng=rng), 64, 0) for _ in range(4)]
        raw[1] = (raw[1][0] | (1 << 50), 64, 0)
        errs.append(env.gather(3, None, 64, skip=100, rng=rng, raw_entries=raw,
                               name="bad entry in the skip"))
        assert errs[-1].err == (0, RESP_DECERR), errs[-1].err
        for c in errs:
            cmds.append(env.submit(c))
            cmds.append(env.submit(env.plain(c.port, rng.randint(1, 2000), rng=rng)))
        await env.wait_all(cmds, 400000, "skip commands")
        bad = [c for c in errs if c.result != "err"]
        assert not bad, f"errors not reported: {bad}"
        n_skip = sum(1 for c in cmds if c.skip)
        self.record(f"{len(cmds)} commands, {n_skip} with a skip "
                    f"({sum(1 for c in cmds if c.skip and c.gather)} gather), "
                    f"{len(errs)} error cases, {sum(c.length for c in cmds)} bytes returned")
