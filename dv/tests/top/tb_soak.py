"""Random top-level soak (dv/tests/cases/soak.py has the rounds and their checks): mixed
compress, decompress (with a stateful stream) and NOP jobs on up to six queues of both QoS
classes, AXI read and write errors, a queue abort, and a reset under traffic followed by a
clean round; random latency, jitter, out-of-order return and backpressure on every AXI channel.
This test runs the short fixed seed of ``make test``; ``make soak`` runs it on more seeds and
rounds (AMP_SOAK_SEED, AMP_SOAK_ROUNDS), outside CI."""

import os
import sys

import pyuvm

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "cases"))

from ampenv import AmpBaseTest  # noqa: E402
from soak import SoakRun  # noqa: E402

SEED = int(os.environ.get("AMP_SOAK_SEED", "6101"))
ROUNDS = int(os.environ.get("AMP_SOAK_ROUNDS", "2"))  # the last one ends in a reset


@pyuvm.test()
class TbSoak(AmpBaseTest):
    def settings(self):
        return {"cycle_budget": 2_000_000 * (ROUNDS + 1), "seed": SEED, "rd_latency": 80,
                "rd_jitter": 60, "wr_latency": 30, "wr_jitter": 30, "reorder": True,
                "pause": {"aw": 0.15, "w": 0.15, "b": 0.15, "ar": 0.15, "r": 0.15}}

    async def body(self):
        await SoakRun(self, self.tbcfg.seed, ROUNDS).run()
