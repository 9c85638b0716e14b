"""Testbench settings of one top-level test run."""

import os
from dataclasses import dataclass, field

from ampmodel import Config


@dataclass
class AmpTbConfig:
    """Clocks, host memory timing and backpressure, seed and cycle budget of a test.

    Periods are in picoseconds. Memory latencies are in core cycles: ``rd_latency`` from the AR
    handshake to the first R beat being offered, ``wr_latency`` from the last W beat to the B
    response being offered; each burst adds a random 0..``*_jitter`` cycles. ``pause`` gives,
    per channel (aw, w, b, ar, r), the probability that the memory holds READY low (aw, w, ar)
    or VALID low (b, r) in a cycle. ``reorder`` lets read bursts of different IDs return out of
    order.
    """

    model: Config
    core_period_ps: int = 2000  # 500 MHz
    reg_period_ps: int = 5000  # 200 MHz
    reg_phase_ps: int = 1370  # offset of the first register clock edge
    rd_latency: int = 20
    rd_jitter: int = 0
    wr_latency: int = 10
    wr_jitter: int = 0
    pause: dict = field(default_factory=lambda: {"aw": 0.0, "w": 0.0, "b": 0.0, "ar": 0.0,
                                                 "r": 0.0})
    axil_pause: float = 0.0  # AXI4-Lite manager: VALID gaps and BREADY/RREADY low
    reorder: bool = False
    seed: int = 1
    cycle_budget: int = 200_000  # core cycles for the whole test

    @staticmethod
    def from_env(**overrides) -> "AmpTbConfig":
        """Configuration named by AMP_CONFIG (server or bringup), with overrides."""
        name = os.environ.get("AMP_CONFIG", "server")
        if name == "server":
            model = Config.server()
        elif name == "bringup":
            model = Config.bringup()
        else:
            raise ValueError(f"AMP_CONFIG={name!r}: expected server or bringup")
        return AmpTbConfig(model=model, **overrides)

    @property
    def name(self) -> str:
        return self.model.name
