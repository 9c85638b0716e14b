"""Top-level test runner: builds amp_top per configuration and runs every tb_*.py module.

Each configuration (server: the parameter defaults; bringup: rtl/top/amp_bringup.f) is built
once with Verilator, assertions on (--assert), random initial state (--x-assign unique,
--x-initial unique, +verilator+rand+reset+2 at run time), the top file list rtl/top/amp_top.f,
every lint/*.vlt control file, the bus checkers bound at amp_top (dv/sva/axi) and the bound
checkers dv/sva/<unit>/ of every unit the top file list builds (their *.f lists, or all their
*.sv files when they have no list). The build leaves out cocotb's --public-flat-rw:
amp_top_public.vlt makes the ports and nets of amp_top and its interface instances visible, the
only signals the tests reach (a test that reaches deeper needs a line there). Every cocotb module
dv/tests/top/tb_*.py is one pytest test per configuration; a module must hold exactly one cocotb
test. Build directory:
build/top/<config>/ (AMP_TOP_BUILD overrides the build/top part; AMP_TOP_F names another
repo-relative top file list, for example a synthesized netlist's). The build is shared by
pytest-xdist workers through a lock and a stamp of its inputs. Coverage build (AMP_COVERAGE=1,
make coverage): line, branch and user coverage (--coverage-line --coverage-user), models in
$AMP_COV_BUILD/top/<config>/ (default build/coverage), and each test writes its data file
$AMP_COV_BUILD/data/top-<config>-<module>.dat (a test that leaves none fails).
"""

import fcntl
import hashlib
import json
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import Verilator, get_results, get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "coverage"))
import coverage_opt  # noqa: E402  (the coverage build option, shared with the unit runner)

REPO = Path(__file__).resolve().parents[3]
TOP = "amp_top"
TOP_F = REPO / os.environ.get("AMP_TOP_F", "rtl/top/amp_top.f")
CONFIGS = {
    "server": [],
    "bringup": [REPO / "rtl/top/amp_bringup.f"],
}
TB_DIR = Path(__file__).resolve().parent
# The longest tests first, so that the parallel run does not end on one of them: module and
# configuration, longest first, by their wall times in one make ci run (-n 8, on a machine shared
# with other builds, so the ranking is approximate); the others follow by module name, server
# first.
LONG_FIRST = ("tb_queue_qos_wrr-server", "tb_compress_conveyor-server",
              "tb_compress_best_mix-bringup", "tb_compress_conveyor-bringup",
              "tb_compress_large-server", "tb_queue_qos_wrr-bringup",
              "tb_compress_best_mix-server", "tb_queue_qos_dispatch-server",
              "tb_queue_qos_dispatch-bringup", "tb_compress_rate-bringup", "tb_compress_rate-server",
              "tb_compress_best-bringup", "tb_compress_best-server",
              "tb_compress_prime_edge-bringup", "tb_compress_dynamic-server",
              "tb_compress_basic-bringup", "tb_inflate_dynblock-bringup",
              "tb_compress_corner-bringup", "tb_compress_huff_corner-server",
              "tb_compress_random-server", "tb_compress_size-server", "tb_compress_large-bringup",
              "tb_compress_basic-server", "tb_dbg_reads-server", "tb_cmpl_write_error-server",
              "tb_compress_throughput-bringup", "tb_compress_throughput_fixed-bringup",
              "tb_inflate_dynerr-bringup", "tb_compress_random-bringup",
              "tb_cmpl_pipelined-bringup", "tb_cmpl_write_error-bringup",
              "tb_compress_early_stop-bringup", "tb_inflate_dynerr-server",
              "tb_inflate_errors-bringup", "tb_compress_lanes-server",
              "tb_compress_axi_err-server", "tb_compress_axi_err-bringup",
              "tb_inflate_errors-server")
TBS = sorted(p.stem for p in TB_DIR.glob("tb_*.py"))


def _run_order(case):
    tb, config = case
    name = f"{tb}-{config}"
    first = LONG_FIRST.index(name) if name in LONG_FIRST else len(LONG_FIRST)
    return first, tb, list(CONFIGS).index(config)


CASES = sorted(((tb, config) for tb in TBS for config in CONFIGS), key=_run_order)
SEED = 12345
PY_PATHS = [REPO / "dv/env", REPO / "dv/model", TB_DIR]


def build_root() -> Path:
    if coverage_opt.ENABLED:
        return coverage_opt.root() / "top"
    root = os.environ.get("AMP_TOP_BUILD")
    return Path(root).resolve() if root else REPO / "build/top"


def expand_f(path: Path, sources: list, params: dict, seen: set, lists=None) -> None:
    """Read a file list: repo-relative sources, nested -f lists, -G parameters.

    ``lists`` collects every file list read, nested ones included.
    """
    if not path.is_file():
        raise FileNotFoundError(f"file list {path.relative_to(REPO)} is missing")
    if path in seen:
        raise ValueError(f"file list {path} includes itself")
    seen = seen | {path}
    if lists is not None:
        lists.append(path)
    tokens = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0].strip()
        tokens += line.split()
    i = 0
    while i < len(tokens):
        t = tokens[i]
        if t == "-f":
            expand_f(REPO / tokens[i + 1], sources, params, seen, lists)
            i += 2
            continue
        if t.startswith("-G"):
            name, _, value = t[2:].partition("=")
            if not name or not value:
                raise ValueError(f"{path.relative_to(REPO)}: bad parameter option {t}")
            params[name] = value
        elif t.startswith("-") or t.startswith("+"):
            raise ValueError(f"{path.relative_to(REPO)}: option {t} not handled by the runner")
        else:
            src = REPO / t
            if not src.is_file():
                raise FileNotFoundError(f"{path.relative_to(REPO)}: {t} is missing")
            if src not in sources:
                sources.append(src)
        i += 1


# Folders of rtl/ without bound checkers of their own: the package and interfaces (no logic) and
# the top level (its bus checkers are dv/sva/axi).
NO_CHECKERS = {"pkg", "top"}


def checker_sources(units: set, sources: list, params: dict) -> None:
    """Bound checkers of dv/sva/axi and of every unit the top file list builds (a unit without
    its checker folder is an error).

    A checker folder's *.f lists are read when it has any, else all its *.sv files.
    """
    axi = REPO / "dv/sva/axi/axi.f"
    if not axi.is_file():
        raise FileNotFoundError("dv/sva/axi/axi.f (the bus checkers) is missing")
    for unit in sorted(units - NO_CHECKERS):
        if not (REPO / "dv/sva" / unit).is_dir():
            raise FileNotFoundError(f"dv/sva/{unit} (bound checkers of rtl/{unit}) is missing")
    for d in sorted(p for p in (REPO / "dv/sva").iterdir() if p.is_dir()):
        if d.name != "axi" and d.name not in units:
            continue
        lists = sorted(d.glob("*.f"))
        if lists:
            for f in lists:
                expand_f(f, sources, params, set())
        else:
            for src in sorted(d.glob("*.sv")):
                if src not in sources:
                    sources.append(src)


def build_inputs(config: str):
    sources, params, lists = [], {}, []
    expand_f(TOP_F, sources, params, set(), lists)
    for f in CONFIGS[config]:
        expand_f(f, sources, params, set())
    units = {f.parent.name for f in lists if f.parent.parent == REPO / "rtl"}
    checker_sources(units, sources, params)
    vlt = sorted((REPO / "lint").glob("*.vlt")) + [PUBLIC_VLT]
    return vlt + sources, params


BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-DECLFILENAME"]
BUILD_ARGS += coverage_opt.BUILD_ARGS
# Signals the tests reach through VPI: the ports and nets of amp_top and the interface instances
# at its level. cocotb's runner would make every signal of the design public (--public-flat-rw),
# which keeps Verilator from optimizing them away and makes the model slower to build and run.
PUBLIC_VLT = TB_DIR / "amp_top_public.vlt"
# Make jobs of a model build: one per CPU, or AMP_BUILD_JOBS where builds share the machine.
BUILD_JOBS = int(os.environ.get("AMP_BUILD_JOBS", "0")) or os.cpu_count() or 1
# C++ optimization of the model's evaluation code (Verilator's OPT_FAST, -Os by default). At -Os
# GCC leaves the wide-word helpers of the generated code out of line; -O2 inlines them, which
# halves the simulation time of the top-level tests; the largest generated file compiles
# faster at -O2 than at -Os.
# The optimization level changes the model's speed only, never a simulated value.
MAKE_ARGS = ["OPT_FAST=-O2"]


class SimBuild(Verilator):
    """cocotb's Verilator runner building without --public-flat-rw (PUBLIC_VLT names the public
    signals instead) and compiling with BUILD_JOBS make jobs and MAKE_ARGS."""

    def _build_command(self):
        verilate, make = super()._build_command()
        if "--public-flat-rw" not in verilate or make[:2] != ["make", "-j"]:
            raise RuntimeError("cocotb's Verilator build command changed: update SimBuild")
        verilate = [a for a in verilate if a != "--public-flat-rw"]
        make = ["make", "-j", str(BUILD_JOBS)] + make[3:] + MAKE_ARGS
        return [verilate, make]


def build(config: str) -> Path:
    """Build (or reuse) the simulator of one configuration; returns its build directory."""
    bdir = build_root() / config
    bdir.mkdir(parents=True, exist_ok=True)
    sources, params = build_inputs(config)
    stamp = hashlib.sha256(json.dumps({
        "sources": [[str(s), s.stat().st_mtime_ns] for s in sources],
        "params": params, "args": BUILD_ARGS, "make": MAKE_ARGS,
    }).encode()).hexdigest()
    with open(bdir / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = bdir / ".stamp"
        exe = bdir / TOP
        if exe.is_file() and stamp_file.is_file() and stamp_file.read_text() == stamp:
            return bdir
        runner = SimBuild()
        runner.build(sources=sources, hdl_toplevel=TOP, parameters=params,
                     build_args=BUILD_ARGS, build_dir=bdir, timescale=("1ns", "1ps"),
                     log_file=bdir / "build.log")
        stamp_file.write_text(stamp)
    return bdir


@pytest.mark.parametrize("tb,config", [pytest.param(tb, config, id=f"{tb}-{config}")
                                       for tb, config in CASES])
def test_top(config: str, tb: str) -> None:
    bdir = build(config)
    for p in PY_PATHS:
        if str(p) not in sys.path:
            sys.path.insert(0, str(p))
    test_dir = bdir / tb
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    cov_args, cov_file = coverage_opt.run_plusargs(f"top-{config}-{tb}")
    runner = get_runner("verilator")
    runner.test(test_module=tb, hdl_toplevel=TOP, hdl_toplevel_lang="verilog",
                build_dir=bdir, test_dir=test_dir,
                results_xml=str(results), seed=SEED,
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"] + cov_args,
                extra_env={"AMP_CONFIG": config,
                           "PYTHONWARNINGS": "ignore::DeprecationWarning"},
                log_file=test_dir / "sim.log")
    num_tests, num_failed = get_results(results)
    coverage_opt.check_written(cov_file)
    assert num_tests == 1, f"{tb}: {num_tests} cocotb tests ran, expected exactly one"
    assert num_failed == 0, f"{tb} ({config}) failed; log in {test_dir / 'sim.log'}"
