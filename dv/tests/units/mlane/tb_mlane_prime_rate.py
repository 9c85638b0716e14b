"""Priming rate and the tokens after a prime. The lane primes at 2 * CLANE_BYTES positions per
cycle (compression algorithm page, "Priming"): one prime beat of 2 * CLANE_BYTES bytes per
cycle with no input gap and no token backpressure. For long primes (the window, and lengths
that are not a multiple of 2 * CLANE_BYTES) of five kinds of data the test measures the cycles
from the first prime beat to the first segment beat (printed per KiB of prime) and the rate
over the middle half of the prime beats, which must reach 2 * CLANE_BYTES bytes per cycle.
Every segment's tokens and the lane's drop count (the prime windows' drops included) are
checked against the reference model by the environment.
"""

import pyuvm

import casegen
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment


@pyuvm.test()
class MlanePrimeRateTest(MlaneBaseTest):
    async def body(self):
        env = self.env
        w2 = 2 * self.W
        win = self.cfg.cwin_bytes
        low = []
        for kind in ("text", "binary", "runs", "incompressible", "mixed"):
            for prime, level in ((win, Level.FAST), (win - 3, Level.DEFAULT),
                                 (win // 2 + w2 // 2 + 1, Level.FAST)):
                lead = 1 + (prime % 7)  # bytes before P0 the lane never sees
                seg_len = 3000
                data = casegen.KINDS[kind](31 + prime % 97, lead + prime + seg_len)
                seg = Segment(data, level, seg_start=lead + prime, prime_len=prime,
                              seg_len=seg_len, name=f"{kind}/prime{prime}/L{level}")
                env.beat_log = []
                env.log_beats = True
                await self.run_segments([seg], "prime rate")
                env.log_beats = False
                beats = env.beat_log
                n_prime = -(-prime // w2)
                assert len(beats) > n_prime, f"{seg}: {len(beats)} beats logged"
                cycles = beats[n_prime] - beats[0]
                lo, hi = n_prime // 4, 3 * n_prime // 4
                rate = (hi - lo) * w2 / max(beats[hi] - beats[lo], 1)
                if rate < w2:
                    low.append((seg.name, rate))
                self.record(f"{seg.name}: prime of {prime} B in {cycles} cycles, "
                            f"{cycles * 1024 / prime:.1f} cycles per KiB "
                            f"({1024 / w2:.0f} at {w2} B/cycle), {rate:.3f} B/cycle over the "
                            f"middle half; drops {seg.exp_drops} predicted")
        assert not low, f"priming below {w2} B/cycle: {low}"
