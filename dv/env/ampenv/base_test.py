"""Base class of the top-level tests."""

import logging

from pyuvm import uvm_test

from .env import AmpEnv
from .tb_config import AmpTbConfig


class AmpBaseTest(uvm_test):
    """Builds the environment with the test's settings, powers the design on, runs ``body``
    and fails on any error the environment recorded or on a job left without its record.

    A test sets its settings by overriding ``settings`` (keyword overrides of AmpTbConfig) and
    writes its stimulus and checks in ``body``. ``self.env``, ``self.reg``, ``self.drv``,
    ``self.mem``, ``self.sb`` and ``self.cfg`` (the ampmodel Config) are available in ``body``.
    """

    def settings(self) -> dict:
        return {}

    def build_phase(self):
        self.log = logging.getLogger(f"cocotb.amp.{type(self).__name__}")
        self.tbcfg = AmpTbConfig.from_env(**self.settings())
        self.cfg = self.tbcfg.model
        self.env = AmpEnv("env", self)
        self.env.tbcfg = self.tbcfg

    async def run_phase(self):
        self.raise_objection()
        try:
            env = self.env
            self.reg = env.reg
            self.drv = env.drv
            self.mem = env.mem
            self.sb = env.sb
            self.clocks = env.clocks
            await env.start()
            self.log.info("%s: configuration %s, core %d ps, register %d ps, seed %d",
                          type(self).__name__, self.cfg.name, self.tbcfg.core_period_ps,
                          self.tbcfg.reg_period_ps, self.tbcfg.seed)
            await self.body()
            env.fail_on_errors()
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def check_phase(self):
        errs = self.env.errors()
        for e in errs[:20]:
            self.log.error("%s", e)
        assert not errs, f"{len(errs)} error(s); first: {errs[0]}"
