"""pytest runner of the match-lane bench: every tb_mlane_*.py in both configurations.

Each configuration is built once with Verilator into build/units/mlane/<config>/ (or
$AMP_MLANE_BUILD/<config>/), assertions on, the bound checkers of dv/sva/mlane and
dv/sva/common compiled in, and each test module runs in its own simulation from random initial
state (dv/tests/units/common/unit_runner.py).
"""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path.insert(0, str(HERE.parent / "common"))

import unit_runner  # noqa: E402

UNIT = "mlane"
CONFIGS = {
    "server": {"CLANE_BYTES": 8, "HASH_BANKS": 16, "HASH_BUCKETS": 4096, "CWIN_BYTES": 32768},
    "bringup": {"CLANE_BYTES": 4, "HASH_BANKS": 4, "HASH_BUCKETS": 512, "CWIN_BYTES": 4096},
}
TOPLEVEL = "amp_mlane_tb"
WRAPPER = HERE / "amp_mlane_tb.sv"
TESTS = sorted(p.stem for p in HERE.glob("tb_mlane_*.py"))
PYPATH = [REPO / "dv" / "model", REPO / "dv" / "tests" / "cases"]


@pytest.mark.parametrize("cfg", sorted(CONFIGS))
@pytest.mark.parametrize("test_module", TESTS)
def test_mlane(cfg, test_module):
    params = CONFIGS[cfg]
    unit_runner.build(UNIT, cfg, TOPLEVEL, WRAPPER, params)
    unit_runner.run(UNIT, cfg, TOPLEVEL, test_module, HERE, params, {}, pypath=PYPATH)
