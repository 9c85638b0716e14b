"""Base test of the table-builder bench: seed, environment start, drain and final checks."""

import os
import random

import cocotb
from pyuvm import uvm_test

from htb_env import HtbEnv, Timing
from tb_util import record_figure, seed_for


class HtbBaseTest(uvm_test):
    """Subclasses give timing() and body(); the base starts, drains and checks."""

    def timing(self):
        return Timing()

    async def body(self):
        raise NotImplementedError

    def record(self, text):
        """A measured figure: printed and appended to the configuration's results file."""
        record_figure(self, text)

    async def run_phase(self):
        self.raise_objection()
        name = type(self).__name__ + "/" + os.environ.get("AMP_CFG", "")
        self.seed = seed_for(name)
        self.rng = random.Random(self.seed)
        self.logger.info(f"seed {self.seed:#x} (AMP_SEED overrides)")
        self.env = HtbEnv(cocotb.top, self.seed, self.logger)
        self.env.timing = self.timing()
        await self.env.start()
        self.cfg = self.env.cfg
        self.n = self.env.n
        await self.body()
        await self.env.wait_idle(200000, "drain")
        e = self.env
        kinds = {}
        for r in e.completed:
            kinds[r.btype] = kinds.get(r.btype, 0) + 1
        self.record(f"{len(e.completed)} results (types {sorted(kinds.items())}), "
                    f"{e.lost} lost to resets, cycles {e.cycle}")
        self.drop_objection()

    def check_phase(self):
        v = self.env.final_checks()
        assert not v, f"{len(v)} violations; first: {v[0]}"
