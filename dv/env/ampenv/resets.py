"""Reset sequences of the two clock domains."""

import random

from cocotb.triggers import ClockCycles, Timer
from cocotb.utils import get_sim_time


class AmpResets:
    """Drives core_rst_ni and reg_rst_ni (active low, asserted asynchronously).

    ``power_on`` holds both resets from time 0 with a falling edge before the first clock edge
    (so the synchronizers clear asynchronously, whatever their random initial state).
    ``pulse`` asserts both resets at arbitrary points of the clock periods, in either order,
    holds them for a number of cycles of each domain and releases them at arbitrary points, as a
    system reset under traffic does. ``wait_out_of_reset`` waits long enough for the design's
    reset synchronizers and the register crossing's reset handshake to finish.
    """

    def __init__(self, dut, clocks, seed: int = 1):
        self.dut = dut
        self.clocks = clocks
        self.rng = random.Random(seed ^ 0x5EED)
        self.count = 0
        self.core_release_ps = None  # time core_rst_ni last rose

    async def power_on(self) -> None:
        self.dut.core_rst_ni.value = 1
        self.dut.reg_rst_ni.value = 1
        self.dut.test_en_i.value = 0
        await Timer(100, unit="ps")
        self.dut.core_rst_ni.value = 0
        self.dut.reg_rst_ni.value = 0

    async def release(self, core_cycles: int = 16, reg_cycles: int = 8) -> None:
        """Release both resets after holding them for the given cycles of each domain."""
        await ClockCycles(self.dut.core_clk_i, core_cycles)
        await ClockCycles(self.dut.reg_clk_i, reg_cycles)
        await Timer(self.rng.randrange(1, self.clocks.core_period_ps), unit="ps")
        self.dut.core_rst_ni.value = 1
        self.core_release_ps = int(get_sim_time("ps"))
        await Timer(self.rng.randrange(1, self.clocks.reg_period_ps), unit="ps")
        self.dut.reg_rst_ni.value = 1
        await self.wait_out_of_reset()

    async def pulse(self, core_cycles: int = None, reg_cycles: int = None,
                    on_asserted=None) -> None:
        """Assert both resets (random order and phase), hold, release.

        ``on_asserted`` is called once both resets are low.
        """
        self.count += 1
        if core_cycles is None:
            core_cycles = self.rng.randrange(3, 40)
        if reg_cycles is None:
            reg_cycles = self.rng.randrange(3, 20)
        first, second = ((self.dut.core_rst_ni, self.dut.reg_rst_ni) if self.rng.random() < 0.5
                         else (self.dut.reg_rst_ni, self.dut.core_rst_ni))
        await Timer(self.rng.randrange(1, self.clocks.core_period_ps), unit="ps")
        first.value = 0
        await Timer(self.rng.randrange(1, 3 * self.clocks.reg_period_ps), unit="ps")
        second.value = 0
        if on_asserted is not None:
            on_asserted()
        await self.release(core_cycles, reg_cycles)

    async def wait_out_of_reset(self) -> None:
        # Two-stage synchronizers in each domain plus the crossing's four-phase reset handshake
        # (about 6 cycles of each clock after the later release); wait well past it.
        await ClockCycles(self.dut.core_clk_i, 24)
        await ClockCycles(self.dut.reg_clk_i, 24)
        await ClockCycles(self.dut.core_clk_i, 4)
