"""Split compress jobs, lanes 2 and 4, each with prime 0, 8K and 32K, over the test
mixes, all formats and both levels, random lengths (some below the split minimum, so that they
run whole) and random source and destination alignments, with
plain and gather sources, huff=fixed (split_matrix; lanes 0 and 1 are tb_compress_split).

The compression algorithm page ("Segment split") fixes the segments from the length, lanes and
prime alone (lanes above NUM_CLANES clamp, prime clamps to the window), and the bit stream of
each segment ("Bit stream of a segment", "Framing", "Completion"): segment 0 carries the header,
every segment but the last ends in an empty stored block, the last carries the final block and
the trailer with the checksum of the whole job. Checks: each record against the reference model
(scoreboard), the destination byte for byte against the model's stream with nothing written past
it, Python's zlib inflates every output to its source, and for every job the model's segments
equal this project's own reading of the split rule (compress_split). Asserted besides: at least
one job split into min(4, NUM_CLANES) segments (lanes=4, clamped to NUM_CLANES).
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest  # noqa: E402
from split_matrix import run_split_matrix  # noqa: E402


@pyuvm.test()
class TbCompressSplit24(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_000_000, "seed": 332, "rd_latency": 60, "rd_jitter": 20,
                "wr_latency": 40, "wr_jitter": 10, "reorder": True}

    async def body(self):
        cases = await run_split_matrix(self, (2, 4), self.tbcfg.seed)
        full = min(4, self.cfg.num_clanes)
        assert any(len(c.plan) == full for c in cases), f"no job split into {full} segments"
