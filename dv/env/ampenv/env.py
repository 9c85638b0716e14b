"""Top-level environment of amp_top."""

import logging

import cocotb
from pyuvm import uvm_env

from .clocks import AmpClocks
from .driver import AmpDriver
from .host_mem import AmpHostMem
from .mem_map import AmpMemMap
from .msi_monitor import AmpMsiMonitor
from .record_monitor import AmpRecordMonitor
from .reg_agent import AmpRegAgent
from .resets import AmpResets
from .scoreboard import AmpScoreboard
from .watchdog import AmpWatchdog


class AmpEnv(uvm_env):
    """Clocks, resets, host memory, register agent, driver, monitors, scoreboard, watchdog.

    The test sets ``tbcfg`` (an ``AmpTbConfig``) before the build phase. ``start`` powers the
    design on; ``reset_under_traffic`` pulses both resets and forgets the jobs in flight;
    ``errors`` gathers every error recorded by the memory and the scoreboard.
    """

    def build_phase(self):
        self.log = logging.getLogger("cocotb.amp.env")
        self.dut = cocotb.top
        self.sb = AmpScoreboard("sb", self)
        self.watchdog = AmpWatchdog("watchdog", self)

    def connect_phase(self):
        cfg = self.tbcfg
        self.clocks = AmpClocks(self.dut)
        self.resets = AmpResets(self.dut, self.clocks, cfg.seed)
        self.mem = AmpHostMem(self.dut, self.clocks, cfg)
        self.reg = AmpRegAgent(self.dut, cfg)
        self.map = AmpMemMap()
        self.sb.bind(self.mem, cfg.model)
        self.rec_mon = AmpRecordMonitor(self.mem, self.sb)
        self.msi_mon = AmpMsiMonitor(self.mem, self.sb)
        self.drv = AmpDriver(self.reg, self.mem, self.sb, self.rec_mon, self.msi_mon, self.map,
                             self.clocks, cfg.model)
        self.drv.fail_check = self.fail_on_errors
        self.watchdog.arm(self.clocks, cfg.cycle_budget)

    async def start(self) -> None:
        cfg = self.tbcfg
        self.dut.core_rst_ni.value = 1
        self.dut.reg_rst_ni.value = 1
        self.dut.test_en_i.value = 0
        self.clocks.start(cfg.core_period_ps, cfg.reg_period_ps, cfg.reg_phase_ps)
        await self.resets.power_on()
        await self.resets.release()

    @property
    def resets_release_ps(self) -> int:
        """Time the core reset input was last released."""
        return self.resets.core_release_ps

    def forget_jobs(self) -> None:
        """Drop every expectation and queue (after a reset the design has none)."""
        self.sb.reset()
        self.rec_mon.clear()
        self.msi_mon.clear()
        self.rec_mon.regions.clear()
        self.mem.readable.clear()
        self.mem.writable.clear()

    async def reset_under_traffic(self, **kw) -> None:
        """Both resets at random points; the jobs in flight are forgotten once both are low."""
        await self.resets.pulse(on_asserted=self.forget_jobs, **kw)

    def errors(self):
        return list(self.mem.errors) + self.sb.final_errors()

    def fail_on_errors(self) -> None:
        errs = list(self.mem.errors) + list(self.sb.errors)
        if errs:
            raise AssertionError(f"{len(errs)} error(s), first: {errs[0]}")
