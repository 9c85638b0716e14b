"""Shared pieces of the unit benches: clock and reset, cycle count, seeds, packed port fields.

Cycle numbers come from simulation time, so every component of a bench agrees on them: cycle
n is the n-th rising edge of the clock since time 0.
"""

import os
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_steps, get_sim_time

CLK_PERIOD_NS = 2


class SimClock:
    """Clock of the DUT (start() starts it); turns simulation time into cycle numbers."""

    def __init__(self, clk, period_ns=CLK_PERIOD_NS):
        self.clk = clk
        self.period_steps = get_sim_steps(period_ns, "ns")
        self.half = self.period_steps // 2
        self.period_ns = period_ns

    def start(self):
        cocotb.start_soon(Clock(self.clk, self.period_ns, unit="ns").start())

    def now(self):
        """Number of the last rising edge (right after RisingEdge: the edge just passed)."""
        return (get_sim_time("step") + self.half) // self.period_steps

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.clk)


async def reset(clk, rst_n, cycles=8):
    rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(clk)
    rst_n.value = 1
    await RisingEdge(clk)


RESULTS_FILE = "measurements.txt"


def record_figure(test, text):
    """A measured figure of ``test`` (a uvm_test): logged, printed and appended to the results
    file of the test's run folder, tagged with the configuration."""
    cfg = os.environ.get("AMP_CFG", "?")
    line = f"[{cfg}] {type(test).__name__}: {text}"
    test.logger.info(line)
    print(line, flush=True)
    with open(RESULTS_FILE, "a", encoding="utf-8") as f:
        f.write(line + "\n")


def seed_for(name):
    """Fixed seed of a test: from its name, unless AMP_SEED overrides it (for reproduction)."""
    env = os.environ.get("AMP_SEED")
    if env:
        return int(env, 0)
    return zlib.crc32(name.encode())


class Packed:
    """Per-port fields packed into one vector: port p at bits [p*width +: width]."""

    def __init__(self, handle, nports, width):
        self.handle = handle
        self.nports = nports
        self.width = width
        self.mask = (1 << width) - 1
        self.values = [0] * nports
        self._written = None

    def set(self, port, value):
        self.values[port] = value & self.mask

    def flush(self):
        v = 0
        for p in range(self.nports - 1, -1, -1):
            v = (v << self.width) | self.values[p]
        if v != self._written:
            self.handle.value = v
            self._written = v

    def read(self):
        v = int(self.handle.value)
        m = self.mask
        w = self.width
        return [(v >> (p * w)) & m for p in range(self.nports)]

    def read_port(self, raw, port):
        return (raw >> (port * self.width)) & self.mask
