"""Hash-bank hazards: consecutive windows that update the bank (and bucket) a window reads.

Inputs are built from a few CLANE_BYTES-wide words whose first trigrams share one hash bank,
some with the same bucket index and some with different ones; every window then reads a bank
that the one or two windows before it are still updating (two hash updates to a bank in the
cycle it is read), and the forwarding must compare bucket indexes, not banks. Words with up to
CLANE_BYTES trigrams in one bank stress the winner selection and the drop count.
"""

import random

import pyuvm

from ampmodel import compress
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment


def bank_words(cfg, rng, count, same_idx):
    """Words of W bytes whose first trigram lies in bank 0; same_idx: one bucket for all."""
    W = cfg.clane_bytes
    words = []
    target = None
    while len(words) < count:
        w = bytes(rng.getrandbits(8) for _ in range(W))
        h = compress.hash3(w[0], w[1], w[2], cfg)
        if h & (cfg.hash_banks - 1):
            continue
        if same_idx:
            if target is None:
                target = h
            elif h != target:
                continue
        elif any(compress.hash3(x[0], x[1], x[2], cfg) == h for x in words):
            continue
        words.append(w)
    return words


def one_bank_word(cfg, rng):
    """A word whose trigrams that start in it all lie in one bank (each next byte is drawn until
    the trigram ending at it falls in the bank of the first)."""
    mask = cfg.hash_banks - 1
    w = bytearray(rng.getrandbits(8) for _ in range(3))
    bank = compress.hash3(w[0], w[1], w[2], cfg) & mask
    while len(w) < cfg.clane_bytes + 2:
        b = rng.getrandbits(8)
        if compress.hash3(w[-2], w[-1], b, cfg) & mask == bank:
            w.append(b)
    return bytes(w[:cfg.clane_bytes])


@pyuvm.test()
class MlaneBankTest(MlaneBaseTest):
    async def body(self):
        cfg = self.cfg
        rng = random.Random(self.seed)
        segs = []
        for k in range(12):
            same = k % 3 == 0
            words = bank_words(cfg, rng, 2 + k % 4, same)
            if k % 4 == 3:
                words.append(one_bank_word(cfg, rng))
            n = rng.choice((40, 300, 2000, 6000))
            data = b"".join(rng.choice(words) for _ in range(n // self.W + 1))[:n]
            for level in (Level.FAST, Level.DEFAULT):
                segs.append(Segment(data, level, name=f"bank{k}/L{level}"))
        # Windows alternating between two buckets of one bank, then the same bucket twice.
        a, b = bank_words(cfg, rng, 2, False)
        segs.append(Segment((a + b) * 300, Level.FAST, name="alternate"))
        segs.append(Segment((a + a + b) * 200, Level.DEFAULT, name="aab"))
        await self.run_segments(segs, "bank")
        total_drops = sum(s.exp_drops for s in segs)
        self.record(f"model drops over the bank inputs: {total_drops}")
        assert total_drops > 0, "bank inputs produce no drop: the generator is wrong"
