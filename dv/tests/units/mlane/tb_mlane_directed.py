"""Directed inputs: empty and tiny segments, the hand-computed cases of the model self-tests
(zero runs, a bank conflict that drops a match, greedy against lazy), runs longer than 258,
short repeating patterns, text, binary and incompressible data, at both levels."""

import pyuvm

import casegen
from ampmodel.codes import Level
from mlane_base import MlaneBaseTest
from mlane_env import Segment


@pyuvm.test()
class MlaneDirectedTest(MlaneBaseTest):
    async def body(self):
        inputs = [b"", b"a", b"ab", b"abc", b"abcd", b"aaaa", bytes(7), bytes(8), bytes(9),
                  bytes(1000), b"wrwwlhdgjwrwwlhdg", b"wrwwlhdgqwrwwlhdg",
                  b"abcUXUXTbculdnxoabculdnxo", (b"abc" * 6)[:16], bytes(259), bytes(517),
                  b"\xff" * 3000, casegen.text(1, 3000), casegen.binary(2, 3000),
                  casegen.incompressible(3, 3000), casegen.runs(4, 3000)]
        for n in range(1, 2 * self.W + 3):
            inputs.append(casegen.text(10 + n, n))
        segs = []
        for level in (Level.FAST, Level.DEFAULT):
            for i, data in enumerate(inputs):
                segs.append(Segment(data, level, name=f"directed{i}/L{level}", tag=i & 15))
        await self.run_segments(segs, "directed")
