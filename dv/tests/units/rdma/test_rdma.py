"""pytest runner of the read DMA unit bench: every test module in both configurations.

Configurations: server (DATA_BYTES 32, OUTSTANDING 64, fixed shares 32/16/8/8) and bring-up
(16, 8, shares 4/2/1/1), four requester ports, where every port's minimum equals its cap (no
shared pool); and the same two with a shared credit pool (server minimums 4/2/2/2 and caps
32/16/16/16, pool 54; bring-up minimums 1/1/1/1 and caps 4/4/2/2, pool 4), on which the credit
pool and skip tests and the random test run. The bench drives cmd_skip on every port (0 where a
test sets none), so the wrapper's SKIP_EN is 1 in every configuration. Builds land in
build/units/rdma/<config>/.
Run: pytest -n 4 dv/tests/units/rdma/test_rdma.py (one test: -k "srv and tb_rdma_random").
Each test's seed is fixed (from its name and configuration); AMP_SEED=<n> overrides it to
reproduce or vary a run. Measured figures go to build/units/rdma/<config>/run/<test>/
measurements.txt and to the log.
"""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "common"))

import unit_runner  # noqa: E402

UNIT = "rdma"
TOPLEVEL = "amp_rdma_tb"
WRAPPER = HERE / "amp_rdma_tb.sv"


def shares(*bursts):
    """PORT_BURSTS_V: 8 bits per port, port 0 in the low bits."""
    return sum(b << (8 * p) for p, b in enumerate(bursts))


CONFIGS = {
    "srv": {"NUM_PORTS": 4, "DATA_BYTES": 32, "OUTSTANDING": 64,
            "PORT_BURSTS_V": shares(32, 16, 8, 8), "SKIP_EN": 1},
    "bu": {"NUM_PORTS": 4, "DATA_BYTES": 16, "OUTSTANDING": 8,
           "PORT_BURSTS_V": shares(4, 2, 1, 1), "SKIP_EN": 1},
    "srvpool": {"NUM_PORTS": 4, "DATA_BYTES": 32, "OUTSTANDING": 64,
                "PORT_BURSTS_V": shares(32, 16, 16, 16), "PORT_MIN_V": shares(4, 2, 2, 2),
                "SKIP_EN": 1},
    "bupool": {"NUM_PORTS": 4, "DATA_BYTES": 16, "OUTSTANDING": 8,
               "PORT_BURSTS_V": shares(4, 4, 2, 2), "PORT_MIN_V": shares(1, 1, 1, 1),
               "SKIP_EN": 1},
}
FIXED_SHARE_TESTS = [
    "tb_rdma_random",
    "tb_rdma_align",
    "tb_rdma_gather",
    "tb_rdma_error",
    "tb_rdma_abort",
    "tb_rdma_isolation",
    "tb_rdma_throughput",
    "tb_rdma_outstanding",
    "tb_rdma_reset",
    "tb_rdma_skip",
]
POOL_TESTS = [
    "tb_rdma_random",
    "tb_rdma_skip",
    "tb_rdma_credit",
]
CASES = ([(c, t) for c in ("srv", "bu") for t in FIXED_SHARE_TESTS]
         + [(c, t) for c in ("srvpool", "bupool") for t in POOL_TESTS])


@pytest.mark.parametrize("cfg,test", CASES)
def test_rdma(cfg, test):
    params = CONFIGS[cfg]
    unit_runner.build(UNIT, cfg, TOPLEVEL, WRAPPER, params)
    env = {"AMP_OUTSTANDING": params["OUTSTANDING"],
           "AMP_PORT_BURSTS": params["PORT_BURSTS_V"],
           "AMP_PORT_MIN": params.get("PORT_MIN_V", params["PORT_BURSTS_V"])}
    unit_runner.run(UNIT, cfg, TOPLEVEL, test, HERE, params, env)
