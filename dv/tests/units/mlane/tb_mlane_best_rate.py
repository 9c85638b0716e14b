"""Level best input rate: CLANE_BYTES / 4 bytes per cycle in search windows (the level's
requirement: at least 2 input bytes per cycle per lane on server, 1 on bring-up) and
CLANE_BYTES / 2 in prime windows (match lane page, Timing), with no input gap and no token
backpressure, on the hardest inputs built here: zeros (every window extends a 258-byte match),
incompressible bytes (every window eight candidates of random chains, no match), a four-letter
alphabet (dense 3- to 5-byte matches, a token per position), runs and overlaps (short distances),
text, trigrams that all fall in one bank (drops, one winner per window) and full chains of one
pattern (every position eight usable slots). Each rate is measured over the middle half of the
input's search byte beats (no pipeline fill or drain); the prime rate over the middle half of
the prime beats of a segment primed with a full window. Asserted for every input: search rate
at least CLANE_BYTES / 4, prime rate at least CLANE_BYTES / 2."""

import random

import pyuvm

import casegen
from ampmodel import compress
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment


def one_bank_bytes(cfg, rng, n):
    """Bytes whose every trigram lies in one chain-hash bank (each next byte is drawn until the
    trigram it ends falls in the bank of the first)."""
    from ampmodel.compress_best import chain_hash
    mask = cfg.hash_banks - 1
    out = bytearray(rng.getrandbits(8) for _ in range(3))
    bank = chain_hash(out[0], out[1], out[2], cfg) & mask
    while len(out) < n:
        b = rng.getrandbits(8)
        if chain_hash(out[-2], out[-1], b, cfg) & mask == bank:
            out.append(b)
    return bytes(out)


@pyuvm.test()
class MlaneBestRateTest(MlaneBaseTest):
    async def body(self):
        env = self.env
        W = self.W
        cfg = self.cfg
        rng = random.Random(self.seed)
        n = 24 * 1024
        unit = rng.randbytes(13)
        inputs = {
            "zeros": bytes(n),
            "incompressible": casegen.incompressible(3, n),
            "alphabet4": bytes(rng.choice(b"acgt") for _ in range(n)),
            "runs": casegen.runs(4, n),
            "overlaps": casegen.overlaps(5, n),
            "text": casegen.text(6, n),
            "one bank": one_bank_bytes(cfg, rng, n),
            "full chains": (unit * (n // len(unit) + 1))[:n],
        }
        low = []
        for name, data in inputs.items():
            env.beat_log = []
            env.log_beats = True
            seg = Segment(data, Level.BEST, name=f"rate/{name}")
            await self.run_segments([seg], "best rate")
            env.log_beats = False
            beats = env.beat_log
            lo, hi = len(beats) // 4, 3 * len(beats) // 4
            rate = (hi - lo) * W / max(beats[hi] - beats[lo], 1)
            toks = len(seg.expected)
            self.record(f"level best, {name}: {rate:.3f} B/cycle sustained (middle half), "
                        f"{toks} tokens, {seg.exp_chain} chain slots compared")
            if rate < W / 4:
                low.append((name, round(rate, 3)))
        # Prime rate: a full window of prime, then 2 KiB of own bytes.
        win = cfg.cwin_bytes
        data = casegen.text_binary(7, win + 2048)
        env.beat_log = []
        env.log_beats = True
        seg = Segment(data, Level.BEST, seg_start=win, prime_len=win, name="rate/prime")
        await self.run_segments([seg], "best prime rate")
        env.log_beats = False
        nprime = win // (2 * W)
        beats = env.beat_log[:nprime]
        lo, hi = len(beats) // 4, 3 * len(beats) // 4
        prate = (hi - lo) * 2 * W / max(beats[hi] - beats[lo], 1)
        self.record(f"level best, prime of {win} bytes: {prate:.3f} B/cycle (middle half)")
        assert compress.expand(seg.expected, data[:win]) == data[win:]
        assert not low, f"level best search rate below {W / 4} B/cycle: {low}"
        assert prate >= W / 2, f"level best prime rate {prate:.3f} below {W / 2} B/cycle"
