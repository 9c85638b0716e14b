"""Queue abort under traffic (register map: QCTRL.ABORT, "Abort"; requirements, corner cases:
a queue abort while the aborted job's reads are still returning and its IDs are being reused).

Two rounds of ``queue_abort.AbortRound`` (its docstring lists every check): queue A runs a split
compress job, inflate jobs, one-lane compress jobs and NOPs while queues B and C run compress,
inflate and NOP jobs; the host memory returns reads after 200 to 300 cycles, out of order across
IDs, with write responses after 60 to 80 cycles. ABORT is written while the split job's first
source reads are outstanding (round 0) and once a quarter of its source has been read (round
1). Every record of A is the model's or ABORTED in ring order, ABORT and ENABLE fall, QHEAD is
one past the last fetched descriptor, B's and C's records and outputs match the model and
inflate with zlib, and A restarts and completes its remaining and new jobs.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest  # noqa: E402
from queue_abort import run_abort_test  # noqa: E402


@pyuvm.test()
class TbQueueAbort(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_500_000, "seed": 2203, "rd_latency": 200, "rd_jitter": 100,
                "wr_latency": 60, "wr_jitter": 20, "reorder": True}

    async def body(self):
        await run_abort_test(self, rounds=2)
