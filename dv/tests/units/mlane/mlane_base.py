"""Base test of the match-lane bench: seed, environment start, drain and final checks."""

import os
import random

import cocotb
from pyuvm import uvm_test

from ampmodel.codes import Level
from mlane_env import MlaneEnv, Segment, Timing
from tb_util import record_figure, seed_for

class MlaneBaseTest(uvm_test):
    """Subclasses give timing() and body(); the base starts, drains and checks."""

    def timing(self):
        return Timing()

    async def body(self):
        raise NotImplementedError

    def record(self, text):
        """A measured figure: printed and appended to the configuration's results file."""
        record_figure(self, text)

    def segment(self, data, level=Level.FAST, **kw):
        return self.env.submit(Segment(data, level, **kw))

    async def run_segments(self, segs, what):
        """Submit segments back to back and wait for all their tokens."""
        for s in segs:
            self.env.submit(s)
        total = sum(s.prime_len + s.seg_len for s in segs)
        stall = max(self.env.timing.in_gap, self.env.timing.tok_stall)
        slow = 1.0 / max(1e-3, 1.0 - stall) * self.env.timing.burst
        budget = int(200 * len(segs) + 8 * slow * (total // self.env.W + 1) + 2000)
        await self.env.wait_done(budget, what)

    async def run_phase(self):
        self.raise_objection()
        name = type(self).__name__ + "/" + os.environ.get("AMP_CFG", "")
        self.seed = seed_for(name)
        self.rng = random.Random(self.seed)
        self.logger.info(f"seed {self.seed:#x} (AMP_SEED overrides)")
        self.env = MlaneEnv(cocotb.top, self.seed, self.logger)
        self.env.timing = self.timing()
        await self.env.start()
        self.cfg = self.env.cfg
        self.W = self.env.W
        await self.body()
        await self.env.wait_done(100000, "drain")
        e = self.env
        self.record(f"{len(e.segments)} segments, {e.beats_in} byte beats, drops "
                    f"{e.evt['drop']} (model {e.exp_evt['drop']}), literals {e.evt['lit']}, "
                    f"matches {e.evt['match']}, chain slots {e.evt['chain']} (model "
                    f"{e.exp_evt['chain']}), cycles {e.clock.now()}")
        self.drop_objection()

    def check_phase(self):
        v = self.env.final_checks()
        assert not v, f"{len(v)} violations; first: {v[0]}"
