"""Degenerate histograms: no distance code, a single distance code (symbols 0, 2 and 29), a
single literal, one literal value repeated, only length symbols, one length symbol with one
distance, every counter at its largest value, a histogram without the end-of-block count (the
unit page: still a valid code), and full alphabets (every symbol used); both huff modes, every
result against the model."""

import pyuvm

import htb_cases
from ampmodel.codes import Huff
from htb_base import HtbBaseTest
from htb_env import Timing


@pyuvm.test()
class HtbDegenerateTest(HtbBaseTest):
    def timing(self):
        return Timing(res_stall=0.2, tbl_stall=0.1, hdr_stall=0.3, burst=3)

    async def body(self):
        env = self.env
        tb = self.cfg.tokbuf_depth
        s = htb_cases.single
        no_eob = ([0] * 286, [0] * 30, 1)
        maxed = ([(1 << 15) - 1] * 286, [(1 << 15) - 1] * 30, 65535)
        cases = [
            ("no distance", s(lits=range(40))),
            ("single distance 2", s(257, 50, 2, 50, lits=[1, 2, 3])),
            ("single distance 0", s(285, 100, 0, 100, lits=[9])),
            ("single distance 29", s(259, 10, 29, 10, lits=range(200))),
            ("single literal", s(lits=[0x61])),
            ("single literal 0", s(lits=[0])),
            ("single literal 255", s(lits=[255])),
            ("one literal value", s(0x41, 5000)),
            ("lengths only", s(270, 300, 5, 300)),
            ("one length one distance", s(257, 1, 0, 1)),
            ("every counter maximal", maxed),
            ("no end-of-block", no_eob),
        ]
        for k in range(3):
            cases.append((f"full alphabet {k}", htb_cases.full_alphabet(self.rng, tb)))
        for name, hist in cases:
            for huff in (Huff.DYNAMIC, Huff.AUTO):
                env.submit(self.rng.randrange(self.n), hist, huff, name=name)
        await env.wait_idle(200000, "degenerate")
        plans = {r.name: r.plan for r in env.completed if r.huff == Huff.DYNAMIC}
        assert plans["no distance"].len_d[:2] == [1, 1] and sum(plans["no distance"].len_d) == 2
        assert plans["single distance 29"].hdist == 30
        assert plans["single literal"].hlit == 257
