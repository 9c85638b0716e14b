"""Long inputs: runs far longer than 258, 258-byte matches at distance exactly CWIN_BYTES,
repeats just inside and just outside the window, and 64 KiB of mixed data, at both levels."""

import pyuvm

import casegen
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment


@pyuvm.test()
class MlaneLongTest(MlaneBaseTest):
    async def body(self):
        win = self.cfg.cwin_bytes
        rng = self.rng
        segs = []
        for level in (Level.FAST, Level.DEFAULT):
            segs.append(Segment(bytes(20000), level, name=f"zeros/L{level}"))
            segs.append(Segment(b"\x5a" * 1031 + b"xyz" * 400 + b"\x5a" * 777, level,
                                name=f"run/L{level}"))
            for seed in range(2):
                segs.append(Segment(casegen.window_edge(seed, win), level,
                                    name=f"window_edge{seed}/L{level}"))
            for dist in (win - 1, win, win + 1):
                body = rng.randbytes(dist)
                segs.append(Segment(body + body[:600], level, name=f"repeat{dist}/L{level}"))
            segs.append(Segment(casegen.far_repeat(level, 3 * win, win), level,
                                name=f"far/L{level}"))
            segs.append(Segment(casegen.mixed(40 + level, 65536), level, name=f"mixed/L{level}"))
        await self.run_segments(segs, "long")
        found = 0
        for s in segs:
            if s.name.startswith("window_edge"):
                found += sum(1 for t in s.expected if t == ("M", 258, win))
        assert found >= 4, "model gives no 258-byte match at distance CWIN_BYTES"
