"""Base test of the write DMA bench: seed, environment start, drain and final checks."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles
from pyuvm import uvm_test

from tb_util import record_figure, seed_for
from wdma_env import WdmaEnv

class WdmaBaseTest(uvm_test):
    """Subclasses give timing() and body(); the base starts, drains and checks."""

    drain_cycles = 200000

    def build_phase(self):
        self.env = WdmaEnv("env", self)

    def timing(self):
        return None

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
        self.env.configure(cocotb.top, self.seed, self.logger)
        await self.env.start(self.timing())
        self.W = self.env.data_bytes
        self.N = self.env.nports
        await self.body()
        env = self.env
        start = env.clock.now()
        while env.agent.busy() or not env.mem_model.idle():
            if env.clock.now() - start > self.drain_cycles:
                break
            await ClockCycles(env.clock.clk, 16)
        await ClockCycles(env.clock.clk, 8)
        m = env.mem_model
        cov = m.coverage_summary()
        self.record(f"bursts {cov['bursts']}, max outstanding {cov['max_outstanding']} of "
                    f"{cov['limit']}, limit reached {cov['times_limit_reached']} times "
                    f"({cov['cycles_at_limit']} cycles), W beats {m.w_beats}, cycles "
                    f"{env.clock.now()}")
        self.drop_objection()

    def check_phase(self):
        v = self.env.final_checks()
        assert not v, f"{len(v)} violations; first: {v[0]}"
