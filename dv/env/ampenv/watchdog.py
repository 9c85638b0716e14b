"""Cycle watchdog: fails the test when it runs past its core-cycle budget."""

import logging

from cocotb.triggers import Timer
from pyuvm import uvm_component


class AmpWatchdog(uvm_component):
    """Counts core cycles in steps of ``STEP`` cycles of the current core period and raises
    when the test's budget is used up, so a hang fails with a message instead of running on.
    """

    STEP = 1000

    def build_phase(self):
        self.log = logging.getLogger("cocotb.amp.watchdog")
        self.budget = None
        self.clocks = None
        self.cycles = 0

    def arm(self, clocks, budget_cycles: int) -> None:
        self.clocks = clocks
        self.budget = budget_cycles

    async def run_phase(self):
        while self.budget is None or self.clocks is None or self.clocks.core_period_ps is None:
            await Timer(1, unit="ns")
        while True:
            await Timer(self.STEP * self.clocks.core_period_ps, unit="ps")
            self.cycles += self.STEP
            if self.cycles > self.budget:
                raise AssertionError(f"cycle watchdog: test passed its budget of {self.budget} "
                                     f"core cycles")
