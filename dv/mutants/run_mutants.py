"""Mutant runner (test plan, "Mutants"): every row of dv/mutants/mutants.csv is a deliberate
test bug, applied to a copy of the tree under build/mutants/<id>/ (rtl/, dv/, lint/ and the
pytest files; the product is never changed) and run against the row's test in the row's
configuration, on the unit bench or the top level as the row says. A row's old text must be on
its line (else the row is wrong: the target fails). A mutant is killed when the test fails
after the simulator was built (a check, a bound assertion or the testbench's cycle watchdog);
a build error fails the target (not a valid mutant), and so does a wall-clock time-out, a
survivor, or a test that does not pass on the unchanged tree (the baseline, run first unless
--no-baseline). A waived row's survival passes with its note as the reason. PYTEST_JOBS
mutants run at once; the C++ of each copy's model is compiled unoptimized.

    python3 dv/mutants/run_mutants.py [--only m01,m02] [--no-baseline] [--score]
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv/mutants/mutants.csv"
OUT = REPO / "build/mutants"
COPY = ("rtl", "dv", "lint", "conftest.py", "pytest.ini")
SEP = " ## "
WALL_S = int(os.environ.get("AMP_MUTANT_WALL_S", "3600"))


def rows():
    with TABLE.open(newline="") as f:
        return list(csv.DictReader(ln for ln in f if not ln.startswith("#")))


def edits(row):
    parts = [row[k].split(SEP) for k in ("file", "line", "old", "new")]
    if len({len(p) for p in parts}) != 1:
        raise ValueError(f"{row['id']}: file, line, old and new lists differ in length")
    return [(f, int(n), o, w) for f, n, o, w in zip(*parts)]


def make_tree(dst: Path, row=None) -> None:
    if dst.exists():
        shutil.rmtree(dst)
    dst.mkdir(parents=True)
    skip = shutil.ignore_patterns("__pycache__", "build", "sim_build", "*.pyc")
    for name in COPY:
        src = REPO / name
        if src.is_dir():
            shutil.copytree(src, dst / name, ignore=skip)
        else:
            shutil.copy2(src, dst / name)
    for rel, n, old, new in (edits(row) if row else []):
        path = dst / rel
        lines = path.read_text().split("\n")
        if old not in lines[n - 1]:
            raise ValueError(f"{row['id']}: {rel}:{n} does not hold {old!r}: {lines[n - 1]!r}")
        lines[n - 1] = lines[n - 1].replace(old, new, 1)
        path.write_text("\n".join(lines))


def script(row):
    if row["bench"] == "top":
        return "dv/tests/top/test_top.py"
    return f"dv/tests/units/{row['bench']}/test_{row['bench']}.py"


_IDS = {}


def case_id(row):
    """The pytest id of the row's test and configuration (``<test>-<config>`` or
    ``<config>-<test>`` as the bench parametrizes), or None."""
    key = script(row)
    if key not in _IDS:
        out = subprocess.run([sys.executable, "-m", "pytest", "--collect-only", "-q", key],
                             cwd=REPO, capture_output=True, text=True).stdout
        _IDS[key] = {ln.split("[", 1)[1].rstrip("]") for ln in out.splitlines() if "[" in ln}
    for cid in (f"{row['test']}-{row['config']}", f"{row['config']}-{row['test']}"):
        if cid in _IDS[key]:
            return cid
    return None


def command(row):
    # --runxfail: a test of the known-issues list reports its failure, never an expected one.
    return [sys.executable, "-m", "pytest", "-q", "-p", "no:xdist", "--runxfail", "-rfE",
            script(row), "-k", f"[{case_id(row)}]"]


def built(tree: Path, row) -> bool:
    """The simulator of the row's bench and configuration was built in this tree (``built``:
    its build folder was removed after a kill)."""
    if (tree / "built").is_file():
        return True
    if row["bench"] == "top":
        return (tree / "build/top" / row["config"] / ".stamp").is_file()
    return (tree / "build/units" / row["bench"] / row["config"] / "build.stamp").is_file()


def run(tree: Path, row, tag: str, log: Path):
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    # The C++ of each mutant's model is compiled unoptimized (OPT_* of Verilator's make
    # include; the unit benches add their own -O1): a build per mutant dominates the run time.
    env["MAKEFLAGS"] = os.environ.get("AMP_MUTANT_MAKEFLAGS",
                                      "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
    env.pop("AMP_TOP_BUILD", None)
    env.pop(f"AMP_{row['bench'].upper()}_BUILD", None)
    t0 = time.monotonic()
    with log.open("w") as f:
        try:
            rc = subprocess.run(command(row), cwd=tree, env=env, stdout=f, stderr=subprocess.STDOUT,
                                timeout=WALL_S).returncode
        except subprocess.TimeoutExpired:
            rc = None
    dt = time.monotonic() - t0
    return verdict_of(tree, row, tag, rc, log), dt, log


def verdict_of(tree: Path, row, tag: str, rc, log: Path) -> str:
    """The run's verdict from its exit code (None: timed out) and its pytest log."""
    text = log.read_text(errors="replace") if log.is_file() else ""
    if rc is None:
        return "wall-clock time-out (no kill)"
    if not re.search(r"^(1 passed|1 failed)\b", text, re.M):
        return f"pytest error (exit {rc}): not one test run"
    if not built(tree, row):
        return "build error"
    if re.search(r"^1 failed\b", text, re.M):
        return "killed" if tag != "base" else "fails"
    return "survived" if tag != "base" else "passes"


def main() -> int:
    ap = argparse.ArgumentParser()
    ap.add_argument("--only", default="", help="comma-separated ids, run in that order")
    ap.add_argument("--score", action="store_true",
                    help="only score the finished runs of build/mutants/<id>/ from their logs "
                         "(a build folder removed before this option existed reads as a "
                         "build error)")
    ap.add_argument("--no-baseline", action="store_true",
                    help="skip the run of each test on the unchanged tree")
    args = ap.parse_args()
    table = rows()
    if args.only:
        order = args.only.split(",")
        by_id = {r["id"]: r for r in table}
        unknown = [i for i in order if i not in by_id]
        if unknown:
            raise SystemExit(f"unknown ids in --only: {unknown}")
        table = [by_id[i] for i in order]  # run in the order given
    jobs = int(os.environ.get("PYTEST_JOBS", "2"))
    t0 = time.monotonic()
    OUT.mkdir(parents=True, exist_ok=True)
    failures = []
    for r in table:
        if case_id(r) is None:
            failures.append(f"{r['id']}: no test {r['test']} in configuration {r['config']} "
                            f"of {script(r)}")
    if failures:
        for f in failures:
            print(f"FAIL {f}")
        return 1

    if not args.no_baseline and not args.score:
        cases = {}
        for r in table:
            cases.setdefault((r["bench"], r["config"], r["test"]), r)
        base = OUT / "base"
        make_tree(base)
        # Cases of one bench and configuration share a build: one worker per build, its cases
        # in sequence, so no two workers build the same simulator.
        groups = {}
        for key, r in cases.items():
            groups.setdefault(key[:2], []).append(r)

        def run_group(rs):
            out = []
            for r in rs:
                log = OUT / f"base-{r['bench']}-{r['config']}-{r['test']}.log"
                out.append((r, *run(base, r, "base", log)))
            return out

        with ThreadPoolExecutor(jobs) as pool:
            for res in pool.map(run_group, groups.values()):
                for r, verdict, dt, log in res:
                    print(f"base {r['bench']:6} {r['config']:8} {r['test']:34} {verdict:10} "
                          f"{dt:7.1f} s", flush=True)
                    if verdict != "passes":
                        failures.append(f"baseline {r['test']} ({r['config']}): {verdict}")

    def one(r):
        tree = OUT / r["id"]
        if args.score:
            log = tree / "mutant.log"
            return r, verdict_of(tree, r, "mut", 0, log), 0.0, log
        make_tree(tree, r)
        verdict, dt, log = run(tree, r, "mut", tree / "mutant.log")
        return r, verdict, dt, log

    results = []
    with ThreadPoolExecutor(jobs) as pool:
        for r, verdict, dt, log in pool.map(one, table):
            ok = verdict == "killed" or (verdict == "survived" and r["result"] == "waived")
            results.append((r, verdict))
            print(f"{r['id']} {r['class']:7} {r['file'].split(SEP)[0]}:{r['line'].split(SEP)[0]:5} "
                  f"{r['bench']}/{r['config']} {r['test']}: {verdict} ({dt:.1f} s)"
                  f"{'' if ok else '  <-- FAIL'}", flush=True)
            if not ok:
                failures.append(f"{r['id']}: {verdict} (log {log.relative_to(REPO)})")
            elif verdict == "killed":
                # Keep the logs only: pytest's and the simulation's.
                for sim in sorted((OUT / r["id"] / "build").rglob("sim.log")):
                    shutil.copy(sim, OUT / r["id"] / "sim.log")
                (OUT / r["id"] / "built").write_text("simulator built; build folder removed\n")
                shutil.rmtree(OUT / r["id"] / "build", ignore_errors=True)
    killed = sum(v == "killed" for _, v in results)
    waived = sum(v == "survived" and r["result"] == "waived" for r, v in results)
    print(f"mutants: {len(results)} run, {killed} killed, {waived} waived, "
          f"{len(failures)} failures; {time.monotonic() - t0:.0f} s", flush=True)
    for f in failures:
        print(f"FAIL {f}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
