"""Bit position ``pos`` per lane (the unit page: 0 for req_first, else (pos + cost of the chosen
type) mod 8 under both modes), observed through huff = auto. After every block of a random
sequence (dynamic, auto choosing stored, fixed or dynamic, first or not) come two probes whose
stored cost at the model's pos ties the fixed cost (fixed chosen) and is one padding bit below
it (stored chosen): their types show the padding before a stored block at the builder's pos
equals the model's. Every result against the model; the first mismatch names the block after
which the positions differ."""

import pyuvm

import htb_cases
from ampmodel.blocks import BT_FIXED, BT_STORED, fixed_cost, plan_block
from ampmodel.codes import Huff
from htb_base import HtbBaseTest


def pad_of(pos):
    return (8 - ((pos + 3) % 8)) % 8


def probe(target_pad, below):
    """A literal-only histogram and source byte count whose stored cost equals its fixed cost
    when the padding is ``target_pad`` (``below``: one bit less, so stored is cheaper)."""
    for j in range(8):
        pairs = list(htb_cases.TIE_STORED_FIXED) + [
            (200 + k, 1) for k in range(j)]
        f_ll, f_d, _ = htb_cases.literal_counts(pairs)
        fx = fixed_cost(f_ll, f_d)
        rest = fx - 35 - target_pad - (1 if below else 0)
        if rest % 8 == 0:
            return (f_ll, f_d, rest // 8)
    raise AssertionError("no probe")


@pyuvm.test()
class HtbPosTest(HtbBaseTest):
    async def body(self):
        env = self.env
        tb = self.cfg.tokbuf_depth
        pos = 0
        for k in range(60):
            kind = self.rng.choice(("dyn", "auto", "stored", "tiny", "first"))
            first = kind == "first"
            if kind == "stored":
                hist = htb_cases.single(lits=self.rng.randbytes(self.rng.randint(50, 3000)))
            elif kind == "tiny":
                hist = htb_cases.single(lits=self.rng.randbytes(self.rng.randint(1, 4)))
            else:
                hist = htb_cases.random_hist(self.rng, tb, 3000)
            huff = Huff.DYNAMIC if kind == "dyn" else Huff.AUTO
            env.submit(0, hist, huff, first, f"block {k} ({kind})")
            p = plan_block(*hist, huff, 0 if first else pos)
            pos = p.next_pos
            for below in (False, True):
                h = probe(pad_of(pos), below)
                pp = plan_block(*h, Huff.AUTO, pos)
                assert pp.btype == (BT_STORED if below else BT_FIXED), "probe does not tie"
                env.submit(0, h, Huff.AUTO, False, f"probe {'below' if below else 'tie'} "
                           f"after block {k}")
                pos = pp.next_pos
        await env.wait_idle(300000, "pos")
