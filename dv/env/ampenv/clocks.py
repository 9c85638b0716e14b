"""Clock generation for the core and register domains."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Timer
from cocotb.utils import get_sim_time


class AmpClocks:
    """Drives core_clk_i and reg_clk_i with independent periods and a phase offset.

    The two domains are asynchronous in the design; the testbench gives them periods whose
    ratio is not an integer by default (2000 ps / 5000 ps, 500 MHz / 200 MHz) and offsets the
    register clock by ``reg_phase_ps``. ``restart`` changes the ratio within a test.
    """

    def __init__(self, dut):
        self.dut = dut
        self.core_period_ps = None
        self.reg_period_ps = None
        self._core = None
        self._reg = None
        self._reg_start = None

    def start(self, core_period_ps: int, reg_period_ps: int, reg_phase_ps: int = 0) -> None:
        for p in (core_period_ps, reg_period_ps):
            if p <= 0 or p % 2:
                raise ValueError(f"clock period {p} ps must be positive and even")
        self.stop()
        self.core_period_ps = core_period_ps
        self.reg_period_ps = reg_period_ps
        self._core = Clock(self.dut.core_clk_i, core_period_ps, unit="ps")
        self._core.start(start_high=False)
        self._reg = Clock(self.dut.reg_clk_i, reg_period_ps, unit="ps")
        if reg_phase_ps:
            self.dut.reg_clk_i.value = 0
            self._reg_start = cocotb.start_soon(self._start_reg_later(reg_phase_ps))
        else:
            self._reg.start(start_high=False)

    async def _start_reg_later(self, phase_ps: int) -> None:
        await Timer(phase_ps, unit="ps")
        self._reg.start(start_high=False)

    def stop(self) -> None:
        if self._reg_start is not None:
            self._reg_start.cancel()
            self._reg_start = None
        for clk in (self._core, self._reg):
            if clk is not None:
                try:
                    clk.stop()
                except RuntimeError:
                    pass
        self._core = None
        self._reg = None

    # Time conversions -------------------------------------------------------------------------
    @staticmethod
    def now_ps() -> int:
        return int(get_sim_time("ps"))

    def core_cycles(self, ps: float) -> float:
        return ps / self.core_period_ps

    def reg_cycles(self, ps: float) -> float:
        return ps / self.reg_period_ps

    async def core_wait(self, cycles: int) -> None:
        await ClockCycles(self.dut.core_clk_i, cycles)

    async def reg_wait(self, cycles: int) -> None:
        await ClockCycles(self.dut.reg_clk_i, cycles)
