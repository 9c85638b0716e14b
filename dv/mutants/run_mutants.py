"""Mutant runner (test plan, "Mutants"): every row of dv/mutants/mutants.csv is a deliberate
test bug, applied to a copy of the tree under build/mutants/ (rtl/, dv/, lint/ and the pytest
files; the product is never changed) and run against the row's test in the row's
configuration, on the unit bench or the top level as the row says.

A row's old text must be on its line, else the row is wrong and the target fails (``--check``
verifies only that, for every row). A mutant is killed when its test fails on a simulator
that was built (a check, a bound assertion or the testbench's cycle watchdog); a build error,
a wall-clock time-out, a survivor, a run in which the fault was not switched on, or a test
that does not pass with no fault (the baseline) fails the target. A waived row's survival
passes with its note as the reason.

Mutant schema (the default): the rows of one bench and configuration are applied to one copy
together, each line rewritten so that the row's fault is selected at run time and the original
text is kept otherwise: ``lhs = (sel == K) ? (new) : (old);`` for an assignment, ``if ((sel ==
K) ? (new) : (old))`` for a condition (``end else begin`` reads as ``if (1'b1)``). ``sel`` is a
variable of each changed module, read at time 0 from the file ``amp_mutant_sel`` in the
simulation's working folder (0, no fault, when the file is absent); the module prints
``AMP_MUTANT m<K> active`` when the selected row is one of its own, and a run without that line
fails. One simulator is built per bench and configuration; the baseline runs on it with no
file, and each mutant's run gets its own build folder holding a hard link to the simulator and
its stamp, so that no two runs share a working folder. A row that cannot be written this way
(an edit outside rtl/, or a line of another form) gets a copy of its own, built for it alone
(``--per-copy`` does that for every row). PYTEST_JOBS simulations (and builds) run at once.

    python3 dv/mutants/run_mutants.py [--only m01,m02] [--no-baseline] [--per-copy] [--check]
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = REPO / "dv/mutants/mutants.csv"
# Output folder: build/mutants, or AMP_MUTANT_BUILD (repository-relative or absolute).
OUT = REPO / os.environ.get("AMP_MUTANT_BUILD", "build/mutants")
COPY = ("rtl", "dv", "lint", "conftest.py", "pytest.ini")
SEP = " ## "
WALL_S = int(os.environ.get("AMP_MUTANT_WALL_S", "3600"))
SEL_FILE = "amp_mutant_sel"
SEL_VAR = "amp_mutant_sel"


def rows():
    with TABLE.open(newline="") as f:
        return list(csv.DictReader(ln for ln in f if not ln.startswith("#")))


def edits(row):
    parts = [row[k].split(SEP) for k in ("file", "line", "old", "new")]
    if len({len(p) for p in parts}) != 1:
        raise ValueError(f"{row['id']}: file, line, old and new lists differ in length")
    return [(f, int(n), o, w) for f, n, o, w in zip(*parts)]


def run_name(row) -> str:
    """The row's id, with its test for a trial run (--tests)."""
    return row["id"] if row["result"] != "trial" else f"{row['id']}-{row['test']}"


def row_num(row) -> int:
    return int(row["id"].lstrip("m"))


def check_rows(table, root: Path = REPO):
    """Problems of the rows whose old text is not on the named line of ``root``'s files."""
    out = []
    for r in table:
        for rel, n, old, _ in edits(r):
            path = root / rel
            if not path.is_file():
                out.append(f"{r['id']}: {rel} is missing")
                continue
            lines = path.read_text().split("\n")
            if not 1 <= n <= len(lines) or old not in lines[n - 1]:
                got = lines[n - 1] if 1 <= n <= len(lines) else "(no such line)"
                out.append(f"{r['id']}: {rel}:{n} does not hold {old!r}: {got!r}")
    return out


# Statement forms of the schema: an assignment (continuous, blocking or nonblocking) and an
# if/else-if condition line ending in begin.
ASSIGN = re.compile(r"^(?P<pre>\s*(?:assign\s+)?[A-Za-z_][\w\.\[\]\s']*?\s*(?:<=|=)(?!=))"
                    r"(?P<rhs>.*);(?P<post>\s*(?://.*)?)$")
COND = re.compile(r"^(?P<pre>\s*(?:end\s+)?(?:else\s+)?)if\s*\((?P<cond>.*)\)"
                  r"(?P<post>\s*begin\s*(?://.*)?)$")
ELSE = re.compile(r"^(?P<pre>\s*(?:end\s+)?else\s+)(?P<post>begin\s*(?://.*)?)$")


def schema_line(line: str, old: str, new: str, k: int):
    """The line with row ``k``'s fault selected at run time, or None when its form is not one
    the schema writes."""
    mut = line.replace(old, new, 1)
    sel = f"({SEL_VAR} == 32'd{k})"
    a, b = ASSIGN.match(line), ASSIGN.match(mut)
    if a and b and a["pre"] == b["pre"] and a["post"] == b["post"]:
        return f"{a['pre']} {sel} ? ({b['rhs'].strip()}) : ({a['rhs'].strip()});{a['post']}"
    a = COND.match(line)
    b = COND.match(mut)
    if a and b is None:
        e = ELSE.match(mut)
        if e and e["pre"] == a["pre"] + "" and a["pre"].rstrip().endswith("else"):
            b = {"pre": a["pre"], "cond": "1'b1", "post": " " + e["post"]}
    if a and b and a["pre"] == b["pre"] and a["post"].strip() == b["post"].strip():
        return f"{a['pre']}if ({sel} ? ({b['cond']}) : ({a['cond']})){a['post']}"
    return None


def schema_decl(ks) -> list:
    """Lines declaring the fault select of one module and reading it at time 0."""
    ids = ", ".join(f"32'd{k}" for k in sorted(ks))
    return [
        f"  // Mutant schema of a copy of the tree (run_mutants.py): rows {sorted(ks)}.",
        f"  int unsigned {SEL_VAR};",
        f"  initial begin : g_{SEL_VAR}",
        "    int fd;",
        "    int rc;",
        f"    {SEL_VAR} = 0;",
        f"    fd = $fopen(\"{SEL_FILE}\", \"r\");",
        "    if (fd != 0) begin",
        f"      rc = $fscanf(fd, \"%d\", {SEL_VAR});",
        "      $fclose(fd);",
        "    end",
        f"    if ({SEL_VAR} inside {{{ids}}}) begin",
        f"      $display(\"AMP_MUTANT m%02d active in %m\", {SEL_VAR});",
        "    end",
        "  end",
    ]


def schema_plan(row):
    """[(file, line, schema text)] of a row, or None when the row needs a copy of its own."""
    plan = []
    for rel, n, old, new in edits(row):
        if not rel.startswith("rtl/") or not rel.endswith(".sv"):
            return None
        lines = (REPO / rel).read_text().split("\n")
        text = schema_line(lines[n - 1], old, new, row_num(row))
        if text is None:
            return None
        plan.append((rel, n, text))
    return plan


def copy_tree(dst: Path) -> None:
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


def make_tree(dst: Path, row=None) -> None:
    """A copy of the tree with one row's edits applied as they stand (a copy of its own)."""
    copy_tree(dst)
    for rel, n, old, new in (edits(row) if row else []):
        path = dst / rel
        lines = path.read_text().split("\n")
        if old not in lines[n - 1]:
            raise ValueError(f"{row['id']}: {rel}:{n} does not hold {old!r}: {lines[n - 1]!r}")
        lines[n - 1] = lines[n - 1].replace(old, new, 1)
        path.write_text("\n".join(lines))


def make_schema_tree(dst: Path, group) -> None:
    """A copy of the tree with the rows of ``group`` (bench, configuration) written as one
    schema: every line rewritten first, then the select declared after each module's ports."""
    copy_tree(dst)
    per_file = {}
    for r in group:
        for rel, n, text in schema_plan(r):
            per_file.setdefault(rel, {})[n] = (text, row_num(r))
    for rel, by_line in per_file.items():
        path = dst / rel
        lines = path.read_text().split("\n")
        for n, (text, _) in by_line.items():
            lines[n - 1] = text
        start = next(i for i, ln in enumerate(lines) if re.match(r"^module\s+amp_\w+", ln))
        end = next(i for i in range(start, len(lines)) if re.match(r"^\s*\);\s*$", lines[i]))
        lines[end + 1:end + 1] = schema_decl({k for _, k in by_line.values()})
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


def build_var(row) -> str:
    return "AMP_TOP_BUILD" if row["bench"] == "top" else f"AMP_{row['bench'].upper()}_BUILD"


def model_dir(root: Path, row) -> Path:
    """The simulator folder of the row's bench and configuration under a build root."""
    return root / row["config"]


def stamp_name(row) -> str:
    return ".stamp" if row["bench"] == "top" else "build.stamp"


def test_dir(root: Path, row) -> Path:
    """The working folder of the row's test (the runners' layout)."""
    if row["bench"] == "top":
        return model_dir(root, row) / row["test"]
    return model_dir(root, row) / "run" / row["test"]


def model_exe(mdir: Path):
    """The simulator executable of a build folder (its one executable file)."""
    exes = [p for p in mdir.iterdir() if p.is_file() and os.access(p, os.X_OK)]
    return exes[0] if len(exes) == 1 else None


def link_model(src_root: Path, dst_root: Path, row) -> None:
    """A build folder of its own for one run: hard links to the simulator and its stamp."""
    src, dst = model_dir(src_root, row), model_dir(dst_root, row)
    if dst_root.exists():
        shutil.rmtree(dst_root)
    dst.mkdir(parents=True)
    exe = model_exe(src)
    if exe is None:
        raise RuntimeError(f"no simulator in {src}")
    os.link(exe, dst / exe.name)
    shutil.copy2(src / stamp_name(row), dst / stamp_name(row))


def run(tree: Path, root: Path, row, log: Path, sel: int = 0):
    """Run the row's test in ``tree`` with build root ``root``; ``sel`` selects a schema
    row (written to the test's working folder). Returns exit code (None: timed out) and
    seconds."""
    env = dict(os.environ)
    env[build_var(row)] = str(root)
    if sel:
        tdir = test_dir(root, row)
        tdir.mkdir(parents=True, exist_ok=True)
        (tdir / SEL_FILE).write_text(f"{sel}\n")
    t0 = time.monotonic()
    with log.open("w") as f:
        try:
            rc = subprocess.run(command(row), cwd=tree, env=env, stdout=f,
                                stderr=subprocess.STDOUT, timeout=WALL_S).returncode
        except subprocess.TimeoutExpired:
            rc = None
    return rc, time.monotonic() - t0


def sim_log(root: Path, row) -> Path:
    return test_dir(root, row) / "sim.log"


def verdict_of(root: Path, row, rc, log: Path, base: bool, linked: bool, sel: int) -> str:
    """The run's verdict from its exit code (None: timed out), its pytest log and its
    simulation log."""
    text = log.read_text(errors="replace") if log.is_file() else ""
    if rc is None:
        return "wall-clock time-out (no kill)"
    if not re.search(r"^(1 passed|1 failed)\b", text, re.M):
        return f"pytest error (exit {rc}): not one test run"
    mdir = model_dir(root, row)
    if not (mdir / stamp_name(row)).is_file():
        return "build error"
    if linked and (mdir / "Vtop.mk").is_file():
        return "simulator rebuilt in the run's folder (stamp mismatch)"
    slog = sim_log(root, row)
    stext = slog.read_text(errors="replace") if slog.is_file() else ""
    if not stext:
        return "no simulation log"
    active = re.findall(r"AMP_MUTANT m(\d+) active", stext)
    if sel and int(row["id"].lstrip("m")) not in {int(a) for a in active}:
        return "fault not switched on (no AMP_MUTANT line)"
    if not sel and active:
        return f"a fault was switched on in a baseline run (m{active[0]})"
    if re.search(r"^1 failed\b", text, re.M):
        return "fails" if base else "killed"
    return "passes" if base else "survived"


def main() -> int:
    ap = argparse.ArgumentParser()
    ap.add_argument("--only", default="", help="comma-separated ids, run in that order")
    ap.add_argument("--no-baseline", action="store_true",
                    help="skip the run of each test with no fault")
    ap.add_argument("--per-copy", action="store_true",
                    help="a copy and a simulator build of its own for every row (no schema)")
    ap.add_argument("--check", action="store_true",
                    help="only check that every row's old text is on its line")
    ap.add_argument("--reuse", action="store_true",
                    help="reuse a schema copy and its simulator that hold the rows (a run "
                         "made before), with the repository's Python files copied over")
    ap.add_argument("--tests", default="",
                    help="with --only: run the rows against these tests instead (comma-"
                         "separated, every row against every test), to look for a test that "
                         "kills a survivor")
    args = ap.parse_args()
    table = rows()
    if args.only:
        order = args.only.split(",")
        by_id = {r["id"]: r for r in table}
        unknown = [i for i in order if i not in by_id]
        if unknown:
            raise SystemExit(f"unknown ids in --only: {unknown}")
        table = [by_id[i] for i in order]  # run in the order given
    if args.tests:
        if not args.only:
            raise SystemExit("--tests needs --only")
        tried = []
        for r in table:
            for t in args.tests.split(","):
                tried.append(dict(r, test=t, result="trial"))
        table = tried
    problems = check_rows(table)
    for r in table:
        if not problems and not args.per_copy and schema_plan(r) is None:
            print(f"{r['id']}: copy of its own (not a schema row)")
    if args.check:
        for p in problems:
            print(f"FAIL {p}")
        print(f"check: {len(table)} rows, {len(problems)} problems")
        return 1 if problems else 0
    if problems:
        for p in problems:
            print(f"FAIL {p}")
        return 1
    jobs = int(os.environ.get("PYTEST_JOBS", "2"))
    t0 = time.monotonic()
    cpu0 = os.times()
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

    # Groups: one schema copy per bench and configuration; rows outside the schema alone.
    groups, alone = {}, []
    for r in table:
        if args.per_copy or schema_plan(r) is None:
            alone.append(r)
        else:
            groups.setdefault((r["bench"], r["config"]), []).append(r)

    def build_group(key, rs):
        """Copy, schema and the simulator build (by the first baseline test of the group,
        or, with --no-baseline, the first row's test with no fault)."""
        tree = OUT / f"schema-{key[0]}-{key[1]}"
        manifest = tree / "schema_rows.txt"
        have = set(manifest.read_text().split()) if manifest.is_file() else set()
        if args.reuse and not {r["id"] for r in rs} <= have:
            # Never remake a copy that another run may be using.
            raise RuntimeError(f"--reuse: {tree} does not hold rows "
                               f"{sorted({r['id'] for r in rs} - have)}")
        if args.reuse:
            # The Python side follows the repository (it is not in the simulator's stamp).
            for src in (REPO / "dv").rglob("*.py"):
                dst = tree / src.relative_to(REPO)
                dst.parent.mkdir(parents=True, exist_ok=True)
                shutil.copy2(src, dst)
        else:
            make_schema_tree(tree, rs)
            manifest.write_text(" ".join(r["id"] for r in rs) + "\n")
        root = tree / "build/base"
        r = rs[0]
        if args.reuse and (model_dir(root, r) / stamp_name(r)).is_file():
            return tree, root, (r, None)  # built before: its baseline runs with the others
        log = OUT / f"base-{r['bench']}-{r['config']}-{r['test']}.log"
        rc, dt = run(tree, root, r, log)
        v = verdict_of(root, r, rc, log, True, False, 0)
        print(f"build+base {r['bench']:6} {r['config']:8} {r['test']:34} {v:10} {dt:7.1f} s",
              flush=True)
        return tree, root, (r, v)

    # Phase 1: the schema builds, and the rows of their own copies (built and run alone).
    results = []
    base_verdicts = {}

    def one_alone(r):
        tree = OUT / run_name(r)
        make_tree(tree, r)
        root = tree / "build/top" if r["bench"] == "top" else tree / f"build/units/{r['bench']}"
        rc, dt = run(tree, root, r, tree / "mutant.log")
        v = verdict_of(root, r, rc, tree / "mutant.log", False, False, 0)
        print(f"  done {run_name(r)} (copy of its own): {v} ({dt:.1f} s)", flush=True)
        return r, v, dt, root

    built = {}

    def group_tasks(key, rs):
        tree, root = built[key]
        out = []
        if not (model_dir(root, rs[0]) / stamp_name(rs[0])).is_file():
            log = OUT / f"base-{key[0]}-{key[1]}-{rs[0]['test']}.log"
            failures.append(f"schema build of {key[0]}/{key[1]} failed (log {log})")
            return out
        # Mutants first, then the baselines of the other tests (every verdict is scored at the
        # end, against its baseline).
        out += [("mut", tree, root, r) for r in rs]
        if not args.no_baseline:
            for r in rs + [a for a in alone if (a["bench"], a["config"]) == key]:
                k3 = (r["bench"], r["config"], r["test"])
                if k3 not in base_verdicts:
                    base_verdicts[k3] = None
                    out.append(("base", tree, root, r))
        return out

    def one(task):
        kind, tree, root, r = task
        tag = "base-" + r["test"] if kind == "base" else run_name(r)
        mroot = tree / "build" / tag
        link_model(root, mroot, r)
        name = f"{tag}-{r['bench']}-{r['config']}" if kind == "base" else run_name(r)
        log = OUT / f"{name}.log"
        sel = 0 if kind == "base" else row_num(r)
        rc, dt = run(tree, mroot, r, log, sel)
        v = verdict_of(mroot, r, rc, log, kind == "base", True, sel)
        slog = sim_log(mroot, r)
        if slog.is_file():
            shutil.copy(slog, OUT / f"{name}.sim.log")
        shutil.rmtree(mroot, ignore_errors=True)
        print(f"  done {name}: {v} ({dt:.1f} s)", flush=True)
        return kind, r, v, dt

    with ThreadPoolExecutor(jobs) as pool:
        futs = {pool.submit(build_group, key, rs): key for key, rs in groups.items()}
        pending = [pool.submit(one_alone, r) for r in alone]
        alone_futs = list(pending)
        for fut in as_completed(list(futs)):
            tree, root, (r, v) = fut.result()
            built[futs[fut]] = (tree, root)
            if v is not None:
                base_verdicts[(r["bench"], r["config"], r["test"])] = v
            pending += [pool.submit(one, t) for t in group_tasks(futs[fut], groups[futs[fut]])]
        for fut in pending:
            fut.result()
        for fut in pending:
            res = fut.result()
            if fut in alone_futs:
                r, v, dt, _ = res
                results.append((r, v, dt))
                continue
            kind, r, v, dt = res
            if kind == "base":
                base_verdicts[(r["bench"], r["config"], r["test"])] = v
                print(f"base {r['bench']:6} {r['config']:8} {r['test']:34} {v:10} {dt:7.1f} s",
                      flush=True)
            else:
                results.append((r, v, dt))
    for r in alone:
        if not args.no_baseline and (r["bench"], r["config"], r["test"]) not in base_verdicts:
            failures.append(f"{r['id']}: no schema build of {r['bench']}/{r['config']} to run "
                            f"its baseline on")

    for k3, v in base_verdicts.items():
        if v != "passes" and not args.no_baseline:
            failures.append(f"baseline {k3[2]} ({k3[0]}/{k3[1]}): {v}")
    order = {run_name(r): i for i, r in enumerate(table)}
    results.sort(key=lambda x: order[run_name(x[0])])
    for r, verdict, dt in results:
        ok = verdict == "killed" or (verdict == "survived" and r["result"] == "waived")
        print(f"{run_name(r)} {r['class']:7} {r['file'].split(SEP)[0]}:{r['line'].split(SEP)[0]:5} "
              f"{r['bench']}/{r['config']} {r['test']}: {verdict} ({dt:.1f} s)"
              f"{'' if ok else '  <-- FAIL'}", flush=True)
        if not ok:
            failures.append(f"{run_name(r)}: {verdict}")
    killed = sum(v == "killed" for _, v, _ in results)
    waived = sum(v == "survived" and r["result"] == "waived" for r, v, _ in results)
    cpu = os.times()
    cpu_s = (cpu.children_user - cpu0.children_user) + (cpu.children_system -
                                                        cpu0.children_system)
    print(f"mutants: {len(results)} run, {killed} killed, {waived} waived, "
          f"{len(failures)} failures; wall {time.monotonic() - t0:.0f} s, "
          f"CPU {cpu_s:.0f} s (children)", flush=True)
    for f in failures:
        print(f"FAIL {f}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
