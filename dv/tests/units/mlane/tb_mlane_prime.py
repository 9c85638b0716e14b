"""Primed segments: the lane gets prime_len bytes before seg_start that enter the hash table
and produce no token; matches reach back into the prime, up to CWIN_BYTES, including a 258-byte
match at distance exactly CWIN_BYTES across the segment start."""

import pyuvm

import casegen
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment


@pyuvm.test()
class MlanePrimeTest(MlaneBaseTest):
    async def body(self):
        win = self.cfg.cwin_bytes
        rng = self.rng
        segs = []
        for level in (Level.FAST, Level.DEFAULT):
            data = casegen.mixed(7 + level, 40000)
            for start, prime, length in ((1000, 1000, 5000), (33000, win, 5000),
                                         (9000, 1, 300), (5003, 4099 if win > 4099 else 37, 3),
                                         (30000, 0, 100), (12345, 200, 0)):
                segs.append(Segment(data, level, seg_start=start, prime_len=prime,
                                    seg_len=length, name=f"prime{prime}@{start}/L{level}"))
            edge = casegen.window_edge(level, win)
            segs.append(Segment(edge, level, seg_start=win, prime_len=win, seg_len=400,
                                name=f"edge/L{level}"))
        await self.run_segments(segs, "prime")
        edge_hits = sum(1 for s in segs if s.name.startswith("edge")
                        and s.expected[0] == ("M", 258, win))
        assert edge_hits == 2, "model misses the 258-byte match across the segment start"
