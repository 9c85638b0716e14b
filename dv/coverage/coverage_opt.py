"""The coverage build option of the test runners (dv/tests/top/test_top.py and
dv/tests/units/common/unit_runner.py), selected by AMP_COVERAGE=1 (make coverage).

A coverage build adds Verilator's line and branch coverage (--coverage-line) and the user
coverage of cover properties and covergroups (--coverage-user), and lives in its own folder,
$AMP_COV_BUILD (default build/coverage, repository-relative or absolute): top-level models in
top/<config>/, unit bench models in units/<unit>/<config>/. Each simulation writes its data file
data/<name>.dat there (+verilator+coverage+file+), the one folder dv/coverage/cov_report.py
merges. A stale file is removed before the run, and a run that leaves no data file fails its
test, so the merge never counts a test twice or misses one silently.
"""

import os
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

_FLAG = os.environ.get("AMP_COVERAGE", "")
if _FLAG not in ("", "0", "1"):
    raise ValueError(f"AMP_COVERAGE={_FLAG!r}: expected 1 (coverage build) or 0 / unset")
ENABLED = _FLAG == "1"
BUILD_ARGS = ["--coverage-line", "--coverage-user"] if ENABLED else []


def root() -> Path:
    """The coverage build folder."""
    path = Path(os.environ.get("AMP_COV_BUILD", "build/coverage"))
    return path if path.is_absolute() else REPO / path


def run_plusargs(name: str):
    """Plusargs of one simulation and its data file (None without coverage)."""
    if not ENABLED:
        return [], None
    data = root() / "data" / f"{name}.dat"
    data.parent.mkdir(parents=True, exist_ok=True)
    data.unlink(missing_ok=True)
    return [f"+verilator+coverage+file+{data}"], data


def check_written(data) -> None:
    """Fails a coverage run whose simulation left no data file."""
    if data is not None and not (data.is_file() and data.stat().st_size > 0):
        raise AssertionError(f"coverage data file {data} was not written")
