"""Level best, directed: every chain depth 1 .. 8 and a ninth candidate lost, the nice stop,
slot ties, deferrals at p+1 and p+2, ties that do not defer, the good-enough skip, a candidate
at distance exactly CWIN_BYTES and one past it, a candidate in the prime, 258-byte matches at
distance CWIN_BYTES, level 3 (handled as default), and text at several NICE / GOOD pairs.
Segments alternate with fast and default ones, so that each level's state starts clean after
the others. Every token beat and the drop, literal, match and chain-depth event counts against
the model; the cases above reached asserted from the model's events on these inputs."""

import random

import pyuvm

import casegen
import mlane_best_cases as bc
from ampmodel.codes import Level
from ampmodel.compress_best import BestLengths
from mlane_base import MlaneBaseTest
from mlane_env import Segment

NEEDED = ["depth%d" % d for d in range(1, 9)] + [
    "nice_stop", "slot_tie", "defer1", "defer2", "lazy_tie", "good_skip", "long"]


@pyuvm.test()
class MlaneBestDirectedTest(MlaneBaseTest):
    async def body(self):
        cfg = self.cfg
        W = self.W
        win = cfg.cwin_bytes
        rng = random.Random(self.seed)
        segs = []
        for depth in range(1, 10):
            data = bc.depth_input(rng, W, depth)
            for nice in (258, 3):
                segs.append(Segment(data, Level.BEST, lengths=BestLengths(nice, 258),
                                    name=f"depth{depth}/nice{nice}"))
        for k, (lbs, good) in enumerate(bc.LAZY_CASES):
            data = bc.lazy_input(rng, W, lbs)
            segs.append(Segment(data, Level.BEST, lengths=BestLengths(258, good),
                                name=f"lazy{k}{lbs}/good{good}"))
            segs.append(Segment(data, (Level.FAST, Level.DEFAULT)[k % 2], name=f"lazy{k}/other"))
        # Distance exactly WIN (usable) and WIN + 64 (not), longer compare length further back.
        q = win + 2 * bc.BLOCK
        buf = bytearray(q + bc.BLOCK)
        pat = bc.nonzero(rng, 2 * W + 1)
        for pos, lb in ((q - win - bc.BLOCK, 7), (q - win, 4)):
            occ = bc.prefix_of(rng, pat, lb)
            buf[pos:pos + len(occ)] = occ
        buf[q:q + len(pat)] = pat
        segs.append(Segment(bytes(buf), Level.BEST, name="window edge"))
        # A candidate in the prime: the prime's last byte and the segment's first match.
        data, q = bc.occurrences(rng, W, [(0, 5), (0, 3)])
        segs.append(Segment(data, Level.BEST, seg_start=q, prime_len=q, name="prime candidate"))
        segs.append(Segment(data, Level.BEST, seg_start=q - 5, prime_len=q - 5,
                            name="prime candidate, unaligned prime"))
        for seed in range(2):
            segs.append(Segment(casegen.window_edge(seed, win), Level.BEST,
                                name=f"258 at WIN {seed}"))
        segs.append(Segment(casegen.text(5, 3000), 3, name="level 3"))
        text = casegen.text_binary(17, 12000)
        for nice, good in ((258, 258), (4, 258), (258, 4), (6, 5), (2 * W - 1, 3), (0, 0)):
            segs.append(Segment(text, Level.BEST, lengths=BestLengths(nice, good),
                                name=f"text nice{nice} good{good}"))
        await self.run_segments(segs, "best directed")
        found = sum(s.expected.count(("M", 258, win)) for s in segs if s.name.startswith("258"))
        ev = bc.coverage(segs, cfg)
        self.record("model events over the inputs: " + ", ".join(
            f"{k} {ev.get(k, 0)}" for k in NEEDED) + f"; 258-byte matches at WIN {found}")
        missing = [k for k in NEEDED if not ev.get(k)]
        assert not missing, f"inputs reach no {missing} (generator)"
        assert found >= 1, "no 258-byte match at distance CWIN_BYTES in the inputs"
