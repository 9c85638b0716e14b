"""Queue abort together with AXI read errors (requirements, corner cases: a queue abort or AXI
error while the aborted job's reads are still returning and its IDs are being reused).

One round of ``queue_abort.AbortRound`` with errors (its docstring lists every check): while
queue A is aborted with its split job's source reads outstanding, an inflate job of queue B
meets SLVERR in the middle of its source (record AXI_RD_ERR / AXI_SLVERR, the queue goes on)
and a one-lane compress job of A meets DECERR on its source (its record is the AXI error record
or ABORTED). Reads return after 200 to 300 cycles, out of order across IDs. Besides: the other
queues' records and outputs match the model and inflate with zlib, A restarts and runs jobs.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest  # noqa: E402
from queue_abort import run_abort_test  # noqa: E402


@pyuvm.test()
class TbQueueAbortErr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 2307, "rd_latency": 200, "rd_jitter": 100,
                "wr_latency": 60, "wr_jitter": 20, "reorder": True}

    async def body(self):
        await run_abort_test(self, rounds=1, err=True)
