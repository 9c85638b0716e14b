"""Base test of the read DMA bench: seed, environment start, drain and final checks."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles
from pyuvm import uvm_test

from tb_util import record_figure, seed_for
from rdma_env import RdmaEnv

class RdmaBaseTest(uvm_test):
    """Subclasses give timing() and body(); the base starts, drains and checks."""

    drain_cycles = 200000

    def build_phase(self):
        self.env = RdmaEnv("env", self)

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
        await env.wait_idle(self.drain_cycles)
        await ClockCycles(env.clock.clk, 8)
        m = env.mem_model
        cov = m.coverage_summary()
        self.record(f"bursts {cov['bursts']}, max outstanding {cov['max_outstanding']} of "
                    f"{cov['limit']} (reached {cov['times_limit_reached']} times, "
                    f"{cov['cycles_at_limit']} cycles), per port max "
                    f"{cov['port_max_outstanding']} of shares {env.port_bursts}, error beats "
                    f"{len(m.error_beats)}, cycles {env.clock.now()}")
        self.drop_objection()

    def check_phase(self):
        v = self.env.final_checks()
        assert not v, f"{len(v)} violations; first: {v[0]}"
