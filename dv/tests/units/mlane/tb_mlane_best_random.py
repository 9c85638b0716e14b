"""Level best, random: segments of every input kind and random length (0 to 12,000 bytes),
random primes (0 to a full window, aligned and not), random BEST_NICE and BEST_GOOD (0 to 511,
given with each command and random between commands), interleaved with level fast and default
segments, with random input gaps, token backpressure and gaps between commands. Tokens and the
four event counts against the model."""

import pyuvm

import casegen
from ampmodel.codes import Level
from ampmodel.compress_best import BestLengths
from mlane_base import MlaneBaseTest
from mlane_env import Segment, Timing


@pyuvm.test()
class MlaneBestRandomTest(MlaneBaseTest):
    def timing(self):
        return Timing(in_gap=0.2, tok_stall=0.3, seg_gap=0.3, burst=6)

    async def body(self):
        rng = self.rng
        cfg = self.cfg
        win = cfg.cwin_bytes
        kinds = sorted(casegen.KINDS)
        segs = []
        for i in range(40):
            kind = kinds[i % len(kinds)]
            n = rng.choice((0, 1, 2, 3, rng.randint(4, 200), rng.randint(200, 3000),
                            rng.randint(3000, 12000)))
            data = casegen.KINDS[kind](rng.getrandbits(32), n)
            prime = 0
            if n > 8 and rng.random() < 0.4:
                prime = min(rng.choice((1, 5, 2 * self.W, 777, win)), n - 1)
            level = Level.BEST if i % 3 else rng.choice((Level.FAST, Level.DEFAULT))
            lengths = BestLengths(rng.choice((0, 3, 4, 5, 7, 2 * self.W, 258, 511,
                                              rng.randint(0, 511))),
                                  rng.choice((0, 3, 4, 6, 2 * self.W - 1, 258, 511,
                                              rng.randint(0, 511))))
            segs.append(Segment(data, level, seg_start=prime, prime_len=prime, lengths=lengths,
                                name=f"r{i}/{kind}/L{level}/n{lengths.nice}g{lengths.good}"))
        await self.run_segments(segs, "best random")
