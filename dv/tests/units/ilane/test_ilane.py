"""pytest runner of the inflate-lane unit bench: every tb_ilane_*.py in both configurations.

Configurations: server (DATA_BYTES 32) and bring-up (DATA_BYTES 16). Each is built once with
Verilator into build/units/ilane/<config>/, or $AMP_ILANE_BUILD/<config>/ (a path relative to
the repository), with assertions on and the bound checkers of dv/sva/ilane and dv/sva/common
compiled in (dv/tests/units/common/unit_runner.py); each test module runs in its own
simulation from random initial state. AMP_ILANE_TRACE=1 logs the start and end of every job.
Run: python3 -m pytest -q -n 2 dv/tests/units/ilane/test_ilane.py (one test: -k "server and
tb_ilane_errors"). Each test's seed is fixed (from its name and configuration); AMP_SEED=<n>
overrides it. Measured figures go to <build>/<config>/run/<test>/measurements.txt and to the
log.
"""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path.insert(0, str(HERE.parent / "common"))

import unit_runner  # noqa: E402

UNIT = "ilane"
CONFIGS = {
    "server": {"DATA_BYTES": 32},
    "bringup": {"DATA_BYTES": 16},
}
TOPLEVEL = "amp_ilane_tb"
WRAPPER = HERE / "amp_ilane_tb.sv"
TESTS = sorted(p.stem for p in HERE.glob("tb_ilane_*.py"))
PYPATH = [REPO / "dv" / "model", REPO / "dv" / "tests" / "cases",
          REPO / "dv" / "tests" / "cases" / "ilane"]
# The lane's checksum engine is the segment unit's (amp_seg_cks and its package and final stage).
SEG_CKS = ["rtl/seg/amp_seg_pkg.sv", "rtl/seg/amp_seg_cks_fin.sv", "rtl/seg/amp_seg_cks.sv"]


@pytest.mark.parametrize("cfg", sorted(CONFIGS))
@pytest.mark.parametrize("test_module", TESTS)
def test_ilane(cfg, test_module):
    params = CONFIGS[cfg]
    unit_runner.build(UNIT, cfg, TOPLEVEL, WRAPPER, params, extra=SEG_CKS)
    env = {k: os.environ[k] for k in ("AMP_SEED", "AMP_ILANE_TRACE") if os.environ.get(k)}
    unit_runner.run(UNIT, cfg, TOPLEVEL, test_module, HERE, params, env, pypath=PYPATH)
