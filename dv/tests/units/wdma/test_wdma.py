"""pytest runner of the write DMA unit bench: every test module in both configurations.

Configurations: server (DATA_BYTES 32, OUTSTANDING 32) and bring-up (16, 4), four writer ports
with ports 2 and 3 (records, MSI) as priority ports. Builds land in build/units/wdma/<config>/.
Run: pytest -n 4 dv/tests/units/wdma/test_wdma.py (one test: -k "srv and tb_wdma_random").
Each test's seed is fixed (from its name and configuration); AMP_SEED=<n> overrides it to
reproduce or vary a run. Measured figures go to build/units/wdma/<config>/run/<test>/
measurements.txt and to the log.
"""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import unit_runner  # noqa: E402

UNIT = "wdma"
TOPLEVEL = "amp_wdma_tb"
WRAPPER = HERE / "amp_wdma_tb.sv"
CONFIGS = {
    "srv": {"NUM_PORTS": 4, "DATA_BYTES": 32, "OUTSTANDING": 32, "PRIORITY_PORTS": 0b1100},
    "bu": {"NUM_PORTS": 4, "DATA_BYTES": 16, "OUTSTANDING": 4, "PRIORITY_PORTS": 0b1100},
}
TESTS = [
    "tb_wdma_align",
    "tb_wdma_random",
    "tb_wdma_capacity",
    "tb_wdma_berr",
    "tb_wdma_priority",
    "tb_wdma_outstanding",
    "tb_wdma_throughput",
    "tb_wdma_reset",
]


@pytest.mark.parametrize("test", TESTS)
@pytest.mark.parametrize("cfg", list(CONFIGS))
def test_wdma(cfg, test):
    params = CONFIGS[cfg]
    unit_runner.build(UNIT, cfg, TOPLEVEL, WRAPPER, params)
    env = {"AMP_OUTSTANDING": params["OUTSTANDING"],
           "AMP_PRIORITY_PORTS": params["PRIORITY_PORTS"]}
    unit_runner.run(UNIT, cfg, TOPLEVEL, test, HERE, params, env)
