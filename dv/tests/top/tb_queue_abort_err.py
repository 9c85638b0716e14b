"""Queue abort together with AXI read errors (requirements, corner cases: a queue abort or AXI
error while the aborted job's reads are still returning and its IDs are being reused).

One round of ``dvq_abort_err.AbortErrRound`` (its docstring and that of
``queue_abort.AbortRound`` list every check): queue A is aborted at once after a DECERR range is
placed on an outstanding source read of A's split job, so that read returns DECERR while the
aborted job's reads drain (its record is the AXI error record or ABORTED), and an inflate job of
queue B meets SLVERR in the middle of its source (record AXI_RD_ERR / AXI_SLVERR, the queue goes
on). Reads return after 200 to 300 cycles, out of order across IDs. Besides: the other queues'
records and outputs match the model and inflate with zlib, A restarts and runs jobs.
"""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest  # noqa: E402
from dvq_abort_err import run_abort_err_test  # noqa: E402


@pyuvm.test()
class TbQueueAbortErr(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 1_000_000, "seed": 2307, "rd_latency": 200, "rd_jitter": 100,
                "wr_latency": 60, "wr_jitter": 20, "reorder": True}

    async def body(self):
        await run_abort_err_test(self)
