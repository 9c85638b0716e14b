"""Sustained input rate: long inputs with no input gap and no token backpressure. The lane is
specified at CLANE_BYTES input bytes per cycle; the rate is measured over the middle half of
each input's byte beats (no pipeline fill or drain) and must reach CLANE_BYTES per cycle."""

import pyuvm

import casegen
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment


@pyuvm.test()
class MlaneThroughputTest(MlaneBaseTest):
    async def body(self):
        env = self.env
        W = self.W
        n = 64 * 1024
        results = []
        for kind in ("text", "binary", "runs", "incompressible", "mixed"):
            for level in (Level.FAST, Level.DEFAULT):
                env.beat_log = []
                env.log_beats = True
                seg = Segment(casegen.KINDS[kind](99, n), level, name=f"{kind}/L{level}")
                await self.run_segments([seg], "throughput")
                env.log_beats = False
                beats = env.beat_log
                lo, hi = len(beats) // 4, 3 * len(beats) // 4
                cycles = beats[hi] - beats[lo]
                rate = (hi - lo) * W / max(cycles, 1)
                total = seg.last_tok_cycle - seg.first_beat_cycle + 1
                results.append((kind, level, rate))
                self.record(f"{kind} level {level}: {rate:.3f} B/cycle sustained "
                            f"(middle half), {n / total:.3f} B/cycle first byte to last token")
        low = [r for r in results if r[2] < W]
        assert not low, f"below {W} B/cycle: {low}"
