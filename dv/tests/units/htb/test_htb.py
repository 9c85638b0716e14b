"""pytest runner of the table-builder bench: every tb_htb_*.py in both configurations.

Each configuration is built once with Verilator into build/units/htb/<config>/ (or
$AMP_HTB_BUILD/<config>/), assertions on, the bound checkers of dv/sva/htb and dv/sva/common
compiled in, and each test module runs in its own simulation from random initial state
(dv/tests/units/common/unit_runner.py).
"""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path.insert(0, str(HERE.parent / "common"))

import unit_runner  # noqa: E402

UNIT = "htb"
CONFIGS = {
    "server": {"NUM_CLANES": 4},
    "bringup": {"NUM_CLANES": 2},
}
TOPLEVEL = "amp_htb_tb"
WRAPPER = HERE / "amp_htb_tb.sv"
TESTS = sorted(p.stem for p in HERE.glob("tb_htb_*.py"))
PYPATH = [REPO / "dv" / "model", REPO / "dv" / "tests" / "cases"]


@pytest.mark.parametrize("cfg", sorted(CONFIGS))
@pytest.mark.parametrize("test_module", TESTS)
def test_htb(cfg, test_module):
    params = CONFIGS[cfg]
    unit_runner.build(UNIT, cfg, TOPLEVEL, WRAPPER, params)
    unit_runner.run(UNIT, cfg, TOPLEVEL, test_module, HERE, params, {}, pypath=PYPATH)
