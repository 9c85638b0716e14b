"""pytest runner of the inflate-lane unit bench: every tb_ilane_*.py in both configurations.

Configurations: server (DATA_BYTES 32) and bring-up (DATA_BYTES 16). Each is built once with
Verilator into build/units/ilane/<config>/, or $AMP_ILANE_BUILD/<config>/ (a path relative to
the repository), with assertions on and the bound checkers of dv/sva/ilane and dv/sva/common
compiled in when present; each test module runs in its own simulation from random initial
state. AMP_ILANE_TRACE=1 logs the start and end of every job.
Run: python3 -m pytest -q -n 2 dv/tests/units/ilane/test_ilane.py (one test: -k "server and
tb_ilane_errors"). Each test's seed is fixed (from its name and configuration); AMP_SEED=<n>
overrides it. Measured figures go to <build>/<config>/run/<test>/measurements.txt and to the
log.
"""

import fcntl
import hashlib
import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[3]
sys.path.insert(0, str(HERE.parent / "common"))

from cocotb_tools.runner import get_results, get_runner  # noqa: E402

import unit_runner  # noqa: E402

CONFIGS = {
    "server": {"DATA_BYTES": 32},
    "bringup": {"DATA_BYTES": 16},
}
TOPLEVEL = "amp_ilane_tb"
WRAPPER = HERE / "amp_ilane_tb.sv"
TESTS = sorted(p.stem for p in HERE.glob("tb_ilane_*.py"))
PYPATH = [HERE, HERE.parent / "common", REPO / "dv" / "model", REPO / "dv" / "tests" / "cases",
          REPO / "dv" / "tests" / "cases" / "ilane"]
# The lane's checksum engine is the segment unit's (amp_seg_cks and its package and final stage).
SEG_CKS = ["rtl/seg/amp_seg_pkg.sv", "rtl/seg/amp_seg_cks_fin.sv", "rtl/seg/amp_seg_cks.sv"]


def build_dir(cfg):
    return REPO / os.environ.get("AMP_ILANE_BUILD", "build/units/ilane") / cfg


def sources():
    src = unit_runner.read_filelist(REPO / "rtl" / "pkg" / "pkg.f")
    src += unit_runner.read_filelist(REPO / "rtl" / "common" / "common.f")
    src += [REPO / f for f in SEG_CKS]
    flist = REPO / "rtl" / "ilane" / "ilane.f"
    if not flist.is_file():
        raise FileNotFoundError("rtl/ilane/ilane.f is missing: no RTL to test")
    src += unit_runner.read_filelist(flist)
    src += unit_runner.checker_sources("ilane")
    src.append(WRAPPER)
    return src


def build(cfg):
    bdir = build_dir(cfg)
    bdir.mkdir(parents=True, exist_ok=True)
    srcs = sources()
    params = CONFIGS[cfg]
    stamp = hashlib.sha256()
    for f in srcs:
        stamp.update(str(f).encode())
        stamp.update(f.read_bytes())
    stamp.update(repr(sorted(params.items())).encode())
    digest = stamp.hexdigest()
    with open(bdir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = bdir / "build.stamp"
        if stamp_file.is_file() and stamp_file.read_text() == digest:
            return
        get_runner("verilator").build(
            sources=srcs,
            hdl_toplevel=TOPLEVEL,
            parameters=params,
            build_dir=bdir,
            build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial",
                        "unique", "-Wno-DECLFILENAME", "--build-jobs", "2", "-CFLAGS", "-O1"],
            timescale=("1ns", "1ps"),
            always=True,
        )
        stamp_file.write_text(digest)


@pytest.mark.parametrize("cfg", sorted(CONFIGS))
@pytest.mark.parametrize("test_module", TESTS)
def test_ilane(cfg, test_module):
    build(cfg)
    bdir = build_dir(cfg)
    tdir = bdir / "run" / test_module
    tdir.mkdir(parents=True, exist_ok=True)
    (tdir / "measurements.txt").unlink(missing_ok=True)
    # The cocotb runner passes sys.path to the simulator as PYTHONPATH (it overrides extra_env).
    for p in reversed(PYPATH):
        if str(p) not in sys.path:
            sys.path.insert(0, str(p))
    env = {"AMP_CFG": cfg}
    for k in ("AMP_SEED", "AMP_ILANE_TRACE"):
        if os.environ.get(k):
            env[k] = os.environ[k]
    xml = get_runner("verilator").test(
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module=test_module,
        build_dir=bdir,
        test_dir=tdir,
        extra_env=env,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        results_xml=str(tdir / "results.xml"),
        timescale=("1ns", "1ps"),
        log_file=tdir / "sim.log",
    )
    ntests, nfail = get_results(Path(xml))
    assert ntests == 1, f"{test_module}: {ntests} tests ran, expected 1"
    assert nfail == 0, f"{test_module} ({cfg}): failed; log in {tdir / 'sim.log'}"
