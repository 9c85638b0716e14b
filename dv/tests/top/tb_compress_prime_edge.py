"""The requirements' corner case of segmenting: a match of length 258 at distance exactly 32768
that reaches back across a segment boundary into primed history (server; bring-up the same at
its 4 KiB window, to which the prime of 32K clamps).

The split rule of the compression algorithm page gives the first position ``seg_start`` of the
last segment of a job of ``N`` bytes with lanes 2 (and lanes 4: two lanes on bring-up) and prime
32K. The lengths, 100,000 bytes with lanes 2 and 140,000 with lanes 4, are above the rule's
two-segment threshold (``N >= 2 * SEG_MIN + p``: 98,304 bytes with the server's prime of 32K,
69,632 with bring-up's 4K), so that both jobs split on both configurations. The test builds the
input so that the 258 bytes at ``seg_start`` repeat the 258 bytes at
``seg_start - WIN``, the first byte of that segment's prime, with zeros between
(casegen.edge_match). It asserts that the model's tokens of that segment start with that match,
``match(258, WIN)``, then compares the design's output with the model's byte for byte (scoreboard
and destination check), and Python's zlib inflates it (a wrong distance or a prime that is not in
the lane's history would change the output or fail to inflate). Both huff=fixed and
huff=dynamic run.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

import casegen  # noqa: E402
from ampenv import AmpBaseTest  # noqa: E402
from ampmodel.codes import Fmt, Huff, Level, Status  # noqa: E402
from compress_jobs import JobFactory  # noqa: E402
from compress_split import split  # noqa: E402

PRIME = 32768
MAX_MATCH = 258


@pyuvm.test()
class TbCompressPrimeEdge(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 361, "rd_latency": 40, "wr_latency": 30,
                "reorder": True}

    async def body(self):
        d = self.drv
        cfg = self.cfg
        win = cfg.cwin_bytes
        jobs = JobFactory(self)
        await d.enable()
        qs = await d.setup_queue(0, 3, msi=True)
        cases = []
        for i, (lanes, n, huff, fmt) in enumerate(((2, 100_000, Huff.FIXED, Fmt.RAW),
                                                    (4, 140_000, Huff.DYNAMIC, Fmt.ZLIB))):
            plan = split(cfg, n, lanes, PRIME)
            k = len(plan) - 1
            at = plan[k][0]
            assert k >= 1 and plan[k][2] == win, f"split {plan}: no primed last segment"
            data = casegen.edge_match(i, n, at, win)
            c = jobs.compress(qs, data, fmt, Level.FAST, huff=huff, lanes=lanes, prime=PRIME,
                              name=f"edge/lanes{lanes}/{huff.name}")
            c.seg = k
            c.at = at
            cases.append(c)
        await jobs.post(qs, cases)
        for c in cases:
            first = c.entry.expected.tokens[c.seg][0]
            assert first == ("M", MAX_MATCH, win), (
                f"{c.name}: the model's segment {c.seg} (at {c.at}) starts with {first}, not "
                f"match({MAX_MATCH}, {win})")
            print(f"[{cfg.name}] {c.name}: segment {c.seg} starts at {c.at} with match"
                  f"({MAX_MATCH}, {win}) into its prime", flush=True)
        await d.wait_idle([qs], timeout_cycles=1_000_000)
        jobs.check_all(cases)
        for c in cases:
            assert c.entry.record.status == Status.OK, f"{c.name}: {c.entry.record.status}"
