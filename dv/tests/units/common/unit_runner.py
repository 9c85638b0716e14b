"""Build and run helpers shared by the unit bench runners (cocotb_tools.runner, Verilator).

Each configuration is built once into build/units/<unit>/<config>/, or
$AMP_<UNIT>_BUILD/<config>/ (a repository-relative path), a lock file serializing pytest-xdist
workers and a stamp of sources and parameters skipping an up-to-date build; each test module
runs in its own simulation so pytest reports every test and configuration. Assertions are on
(--assert), the designers' bound checkers of the common cells and of the unit are compiled in
(a missing checker folder is an error), and state starts random (+verilator+rand+reset+2).
The build leaves out cocotb's --public-flat-rw: unit_public.vlt makes the bench wrapper's ports
and nets visible, the only signals the benches reach, and keeps the design's other signals
private so that Verilator can optimize them. Coverage build (AMP_COVERAGE=1, make coverage):
line, branch and user coverage, models in $AMP_COV_BUILD/units/<unit>/<config>/ (default
build/coverage), and each test writes $AMP_COV_BUILD/data/unit-<unit>-<config>-<module>.dat.
"""

import fcntl
import hashlib
import os
import sys
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results, get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "coverage"))
import coverage_opt  # noqa: E402  (the coverage build option, shared with the top runner)

UNITS_DIR = Path(__file__).resolve().parents[1]
REPO = Path(__file__).resolve().parents[4]
COMMON_DIR = UNITS_DIR / "common"
PUBLIC_VLT = COMMON_DIR / "unit_public.vlt"
# Make jobs of a model build: one per CPU, or AMP_BUILD_JOBS where builds share the machine.
BUILD_JOBS = int(os.environ.get("AMP_BUILD_JOBS", "0")) or os.cpu_count() or 1


class SimBuild(Verilator):
    """cocotb's Verilator runner building without --public-flat-rw (PUBLIC_VLT names the public
    signals instead) and compiling with BUILD_JOBS make jobs."""

    def _build_command(self):
        verilate, make = super()._build_command()
        if "--public-flat-rw" not in verilate or make[:2] != ["make", "-j"]:
            raise RuntimeError("cocotb's Verilator build command changed: update SimBuild")
        verilate = [a for a in verilate if a != "--public-flat-rw"]
        make = ["make", "-j", str(BUILD_JOBS)] + make[3:]
        return [verilate, make]


def read_filelist(path):
    out = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if line:
            out.append(REPO / line)
    return out


def checker_sources(unit):
    """The designers' checkers of the common cells and of the unit: the folder's file list
    (*.f) when there is one, else every .sv file, checker modules before bind files."""
    out = []
    for d in (REPO / "dv" / "sva" / "common", REPO / "dv" / "sva" / unit):
        if not d.is_dir():
            raise FileNotFoundError(f"{d.relative_to(REPO)} (bound checkers) is missing")
        lists = sorted(d.glob("*.f"))
        if lists:
            for fl in lists:
                out += read_filelist(fl)
            continue
        files = sorted(d.glob("*.sv"))
        out += [f for f in files if "bind" not in f.name] + [f for f in files if "bind" in f.name]
    return out


def sources(unit, wrapper, extra=()):
    """Package, common cells, ``extra`` (repository-relative files the unit uses from other
    units), the unit's file list, the checkers and the bench wrapper."""
    src = [PUBLIC_VLT]
    src += read_filelist(REPO / "rtl" / "pkg" / "pkg.f")
    src += read_filelist(REPO / "rtl" / "common" / "common.f")
    src += [REPO / f for f in extra]
    flist = REPO / "rtl" / unit / f"{unit}.f"
    if not flist.is_file():
        raise FileNotFoundError(f"{flist.relative_to(REPO)} is missing: no RTL to test")
    src += read_filelist(flist)
    src += checker_sources(unit)
    src.append(REPO / "dv" / "sva" / "axi" / "amp_axi4_mgr_chk.sv")
    src.append(wrapper)
    return src


def build_dir(unit, cfg):
    if coverage_opt.ENABLED:
        return coverage_opt.root() / "units" / unit / cfg
    root = os.environ.get(f"AMP_{unit.upper()}_BUILD", f"build/units/{unit}")
    return REPO / root / cfg


def build(unit, cfg, toplevel, wrapper, params, extra=()):
    bdir = build_dir(unit, cfg)
    bdir.mkdir(parents=True, exist_ok=True)
    srcs = sources(unit, wrapper, extra)
    stamp = hashlib.sha256()
    for f in srcs:
        stamp.update(str(f).encode())
        stamp.update(f.read_bytes())
    stamp.update(repr(sorted(params.items())).encode())
    stamp.update(repr(coverage_opt.BUILD_ARGS).encode())
    digest = stamp.hexdigest()
    with open(bdir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = bdir / "build.stamp"
        if stamp_file.is_file() and stamp_file.read_text() == digest:
            return bdir
        runner = SimBuild()
        runner.build(
            sources=srcs,
            hdl_toplevel=toplevel,
            parameters=params,
            build_dir=bdir,
            build_args=["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial",
                        "unique", "-Wno-DECLFILENAME", "--build-jobs", "4",
                        "-CFLAGS", "-O1"] + coverage_opt.BUILD_ARGS,
            timescale=("1ns", "1ps"),
            always=True,
        )
        stamp_file.write_text(digest)
    return bdir


def run(unit, cfg, toplevel, test_module, test_dir, params, extra_env, seed=1, pypath=()):
    """Run one cocotb module; ``test_dir`` and ``pypath`` join the simulator's Python path."""
    bdir = build_dir(unit, cfg)
    tdir = bdir / "run" / test_module
    tdir.mkdir(parents=True, exist_ok=True)
    (tdir / "measurements.txt").unlink(missing_ok=True)
    # The cocotb runner passes sys.path to the simulator as PYTHONPATH, over extra_env's.
    for p in reversed([test_dir, COMMON_DIR, *pypath]):
        if str(p) not in sys.path:
            sys.path.insert(0, str(p))
    env = {k: str(v) for k, v in extra_env.items()}
    env["AMP_CFG"] = cfg
    cov_args, cov_file = coverage_opt.run_plusargs(f"unit-{unit}-{cfg}-{test_module}")
    runner = get_runner("verilator")
    xml = runner.test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=test_module,
        build_dir=bdir,
        test_dir=tdir,
        extra_env=env,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + cov_args,
        results_xml=str(tdir / "results.xml"),
        timescale=("1ns", "1ps"),
        log_file=tdir / "sim.log",
    )
    ntests, nfail = get_results(Path(xml))
    coverage_opt.check_written(cov_file)
    assert ntests == 1, f"{test_module}: {ntests} tests ran, expected 1"
    assert nfail == 0, f"{test_module} ({cfg}): failed; log in {tdir / 'sim.log'}"
    return tdir
