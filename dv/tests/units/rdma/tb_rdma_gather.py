"""Gather lists: odd and zero-length entries, cmd_len below the entries' sum, gather errors.

Lists of 1 to 40 entries with odd addresses and lengths, zero-length entries between and at
both ends, entries across 4 KiB pages, long entries, and cmd_len cutting the last needed entry.
Gather error cases of the specification: list address not a multiple of 16 (SLVERR, nothing
read), entries ending before cmd_len (SLVERR after the full beats of all entries), cnt 0 with
cmd_len > 0 (SLVERR), an entry address with bits 63..48 set (DECERR after the entries before
it). Zero-length gather commands (also with a misaligned list address) return one empty beat
and read nothing. Plain commands are mixed in on the same ports.
"""

import pyuvm

from rdma_base import RdmaBaseTest


@pyuvm.test()
class RdmaGatherTest(RdmaBaseTest):
    def entries(self, port, count, rng, short=False):
        env = self.env
        out = []
        for _ in range(count):
            r = rng.random()
            if r < 0.15:
                n = 0
            elif short or r < 0.7:
                n = rng.randint(1, 3 * self.W)
            else:
                n = rng.randint(3 * self.W, 6000)
            out.append((env.alloc(port, max(n, 1), rng=rng), n))
        return out

    async def body(self):
        env = self.env
        rng = self.rng
        cmds = []
        for i in range(48):
            port = i % self.N
            ents = self.entries(port, rng.randint(1, 40), rng, short=(i % 3 == 0))
            if i % 7 == 0:
                ents = [(0, 0)] + ents + [(0, 0)]
            total = sum(n for _, n in ents)
            if i % 4 == 1 and total > 2:
                length = rng.randint(1, total - 1)
            else:
                length = total
            cmds.append(env.submit(env.gather(port, ents, length, rng=rng)))
            if i % 5 == 0:
                cmds.append(env.submit(env.plain(port, rng.randint(1, 3000), rng=rng)))
        # Zero-length gather commands, one with a misaligned list address.
        for port in range(self.N):
            cmds.append(env.submit(env.gather(port, self.entries(port, 3, rng), 0, rng=rng)))
        cmds.append(env.submit(env.gather(1, [(0x1234, 10)], 0,
                                          list_addr=env.alloc(1, 64, rng=rng) | 8)))
        # Gather errors.
        errs = []
        errs.append(env.gather(0, self.entries(0, 4, rng), 100,
                               list_addr=env.alloc(0, 128, rng=rng) // 16 * 16 + 4))
        ents = self.entries(1, 5, rng)
        errs.append(env.gather(1, ents, sum(n for _, n in ents) + 77, rng=rng))
        errs.append(env.gather(2, [], 64, rng=rng))
        ents = self.entries(3, 6, rng)
        raw = [(a, n if n else 5, 0) for a, n in ents]
        raw[3] = (raw[3][0] | (1 << 50), raw[3][1], 0)
        errs.append(env.gather(3, None, sum(n for _, n, _ in raw), rng=rng, raw_entries=raw))
        for c in errs:
            assert c.err is not None
            cmds.append(env.submit(c))
            cmds.append(env.submit(env.plain(c.port, rng.randint(1, 2000), rng=rng)))
        await env.wait_all(cmds, 400000, "gather commands")
        bad = [c for c in errs if c.result != "err"]
        assert not bad, f"gather errors not reported: {bad}"
        self.record(f"{len(cmds)} commands ({sum(1 for c in cmds if c.gather)} gather, "
                    f"{len(errs)} gather errors), {sum(c.length for c in cmds)} bytes")
