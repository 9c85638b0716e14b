"""Level best across the window's end: one pattern repeated at a spacing of 0.55 CWIN_BYTES
(rounded to 64 bytes), zeros between, so that a chain holds slots past WIN (not usable) and a
slot whose real distance passes 4 * CWIN_BYTES = 2^POS_W (a distance taken modulo the stored
position width alone would look usable again); a spacing just below WIN (every chain's slot 0
usable, slot 1 not) and one of WIN + 64 (nothing usable). On bring-up (4 KiB window) also the
spacings 0.6, 0.8 and 0.95 WIN and a segment primed with a full window (prime positions in the
cut chains); the server's inputs are 4.4 windows long and run at 2 B/cycle, so it runs the
first three only. Tokens and the four event counts against the model, whose usable slots are
those within WIN of the position."""

import random

import pyuvm

import mlane_best_cases as bc
from ampmodel import compress_best
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment


@pyuvm.test()
class MlaneBestWrapTest(MlaneBaseTest):
    async def body(self):
        win = self.cfg.cwin_bytes
        rng = random.Random(self.seed)
        segs = []
        # Eight slots spaced 0.55 WIN: the oldest at 4.4 WIN, 0.4 WIN modulo 4 * WIN.
        spacing = int(0.55 * win) // bc.BLOCK * bc.BLOCK
        segs.append(Segment(bc.wrap_input(rng, win, spacing, 8), Level.BEST,
                            name=f"spacing {spacing}"))
        segs.append(Segment(bc.wrap_input(rng, win, win - bc.BLOCK, 2), Level.BEST,
                            name="spacing WIN - 64"))
        segs.append(Segment(bc.wrap_input(rng, win, win + bc.BLOCK, 2), Level.BEST,
                            name="spacing WIN + 64"))
        if win <= 4096:
            # Bring-up's small window also runs a primed input and more spacings.
            for frac, count in ((0.6, 9), (0.8, 7), (0.95, 6)):
                spacing = int(frac * win) // bc.BLOCK * bc.BLOCK
                segs.append(Segment(bc.wrap_input(rng, win, spacing, count), Level.BEST,
                                    name=f"spacing {spacing}"))
            data = bc.wrap_input(rng, win, int(0.6 * win) // bc.BLOCK * bc.BLOCK, 9)
            segs.append(Segment(data, Level.BEST, seg_start=win, prime_len=win,
                                name="primed spacing 0.6 WIN"))
        await self.run_segments(segs, "best wrap")
        # The inputs must hold chains that the window cuts, with slots whose distance modulo
        # 4 * CWIN_BYTES would look usable.
        cut = alias = 0
        for s in segs:
            scan = compress_best.chain_candidates(s.src, self.cfg, s.seg_start, s.seg_end,
                                                  s.prime_len)
            cut += scan.cut
            alias += scan.alias
        matches = sum(1 for s in segs for t in s.expected if t[0] == "M")
        self.record(f"model: {cut} served positions with a valid slot past WIN, {alias} of them "
                    f"with one at a distance of 1 .. WIN modulo 4 * WIN; {matches} matches")
        assert matches > 0 and cut > 0 and alias > 0, "generator reaches no cut or aliased chain"
