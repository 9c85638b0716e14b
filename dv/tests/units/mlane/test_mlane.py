"""pytest runner of the match-lane bench: every tb_mlane_*.py in both configurations.

Each configuration is built once with Verilator (assertions on, bound checkers of dv/sva/mlane
and dv/sva/common compiled in when present) and each test module runs in its own simulation
from random initial state.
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
    "server": {"CLANE_BYTES": 8, "HASH_BANKS": 16, "HASH_BUCKETS": 4096, "CWIN_BYTES": 32768},
    "bringup": {"CLANE_BYTES": 4, "HASH_BANKS": 4, "HASH_BUCKETS": 512, "CWIN_BYTES": 4096},
}
TOPLEVEL = "amp_mlane_tb"
WRAPPER = HERE / "amp_mlane_tb.sv"
TESTS = sorted(p.stem for p in HERE.glob("tb_mlane_*.py"))
PYPATH = [HERE, HERE.parent / "common", REPO / "dv" / "model", REPO / "dv" / "tests" / "cases"]


def build_dir(cfg):
    return REPO / "build" / "model" / "mlane" / cfg


def build(cfg):
    bdir = build_dir(cfg)
    bdir.mkdir(parents=True, exist_ok=True)
    srcs = unit_runner.sources("mlane", WRAPPER)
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
                        "unique", "-Wno-DECLFILENAME", "--build-jobs", "4", "-CFLAGS", "-O1"],
            timescale=("1ns", "1ps"),
            always=True,
        )
        stamp_file.write_text(digest)


@pytest.mark.parametrize("cfg", sorted(CONFIGS))
@pytest.mark.parametrize("test_module", TESTS)
def test_mlane(cfg, test_module):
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
