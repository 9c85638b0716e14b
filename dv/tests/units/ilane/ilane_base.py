"""Base test of the inflate-lane bench: seed, environment start, drain and final checks."""

import os
import random

import cocotb
from cocotb.triggers import RisingEdge
from pyuvm import uvm_test

from ilane_env import IlaneEnv, Job, Timing
from tb_util import record_figure, seed_for

class IlaneBaseTest(uvm_test):
    """Subclasses give timing() and body(); the base starts, drains and checks."""

    def timing(self):
        return Timing()

    async def body(self):
        raise NotImplementedError

    def record(self, text):
        """A measured figure: printed and appended to the configuration's results file."""
        record_figure(self, text)

    def job(self, src, fmt, **kw):
        return self.env.submit(Job(src, fmt, **kw))

    async def wait_cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.env.dut.clk_i)

    async def run_jobs(self, jobs, what, factor=1.0):
        """Submit jobs back to back and wait for all their results."""
        for j in jobs:
            self.env.submit(j)
        await self.env.wait_done(self.env.budget(jobs, factor), what)

    async def run_phase(self):
        self.raise_objection()
        name = type(self).__name__ + "/" + os.environ.get("AMP_CFG", "")
        self.seed = seed_for(name)
        self.rng = random.Random(self.seed)
        self.logger.info(f"seed {self.seed:#x} (AMP_SEED overrides)")
        self.env = IlaneEnv(cocotb.top, self.seed, self.logger)
        self.env.timing = self.timing()
        await self.env.start()
        self.W = self.env.W
        await self.body()
        await self.env.wait_done(200000, "drain")
        e = self.env
        self.record(f"{len(e.jobs)} jobs, {e.wr_total} output bytes, {e.abort_count} read "
                    f"aborts, {len(e.violations)} violations ({e.hangs} hangs), cycles {e.cycle}")
        self.drop_objection()

    def check_phase(self):
        v = self.env.final_checks()
        other = [x for x in v if "hang, no handshake" not in x]
        for x in other[:10]:
            self.logger.error(f"violation: {x}")
        assert not v, f"{len(v)} violations ({self.env.hangs} hangs); first: {v[0]}"
