"""Coverage report of make coverage: merges the data files of a coverage run and checks them.

Usage: cov_report.py BUILD  (BUILD is the coverage build folder, $AMP_COV_BUILD)

1. Checks the data against the test list of make test (pytest --collect-only dv): every
   simulation test of the list must have left its data file, no data file may belong to a test
   outside the list, and none may be older than the model it ran on (the data of an earlier
   run). The data of a test that did not pass (its cocotb results file shows a failure, as the
   known-issues list's expected failures do) is left out of the merge and listed. The data may
   come from `make coverage` itself or from `AMP_COVERAGE=1 make test` (make coverage
   COV_TESTS=reuse).
2. Merges the data files kept with verilator_coverage into BUILD/merged.dat and writes annotated
   sources to BUILD/annotated/ (verilator_coverage --annotate).
3. Line and branch figures over rtl/ only (the test benches, the bound checkers and Verilator's
   own library are not counted), points of every instance of a module taken together and both
   configurations merged. Branches are Verilator's branch points (each arm of an if/else and of
   a conditional operator); lines are the source lines its line and branch points list, and a
   line counts as covered only when every point that lists it was hit.
4. The exclusions of dv/coverage/exclusions.txt, one per line, each with its reason.
5. Every cover property and covergroup bin of the build (user coverage), hit or missed by name.

Prints a per-unit table, the cover points and the uncovered lines (also written to
BUILD/holes.txt). Fails (exit 1) when a figure is under 90 %, a cover point is missed, a data
file is missing, stale or unparsed, the merge fails, or an exclusion is malformed or matches
nothing.
"""

import collections
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path
from xml.etree import ElementTree

REPO = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.txt"
TARGET = 90.0
# Each top-level configuration must have left data: its absence means the run was cut short.
REQUIRED_PREFIXES = ("top-server-", "top-bringup-")
LINE_RE = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(Exception):
    pass


def expected_runs():
    """Data file name -> (model stamp, cocotb results file) of every simulation test of the list,
    relative to the coverage build folder, from the node ids pytest collects under dv/ (the
    runners name the files top-<config>-<module>.dat and unit-<unit>-<config>-<module>.dat)."""
    env = dict(os.environ, AMP_COVERAGE="1")
    res = subprocess.run([sys.executable, "-m", "pytest", "--collect-only", "-q", "dv"],
                         cwd=REPO, env=env, capture_output=True, text=True)
    if res.returncode != 0:
        raise CoverageError("pytest --collect-only dv failed:\n" + res.stdout[-2000:]
                            + res.stderr[-2000:])
    runs = {}
    for node in res.stdout.splitlines():
        m = re.match(r"^dv/tests/(top|units/(\w+))/test_\w+\.py::test_\w+\[([\w-]+)\]$", node)
        if not m:
            continue
        ids = m.group(3).split("-")
        modules = [i for i in ids if i.startswith("tb_")]
        if len(ids) != 2 or len(modules) != 1:
            raise CoverageError(f"test id {node}: configuration and module not recognised")
        module = modules[0]
        cfg = ids[1 - ids.index(module)]
        if m.group(1) == "top":
            runs[f"top-{cfg}-{module}.dat"] = (f"top/{cfg}/.stamp",
                                               f"top/{cfg}/{module}/results.xml")
        else:
            unit = m.group(2)
            runs[f"unit-{unit}-{cfg}-{module}.dat"] = (
                f"units/{unit}/{cfg}/build.stamp", f"units/{unit}/{cfg}/run/{module}/results.xml")
    if not runs:
        raise CoverageError("pytest collected no simulation test under dv/")
    return runs


def passed(results: Path) -> bool:
    """The cocotb results file records one test and no failure or error."""
    if not results.is_file():
        return False
    tests = fails = 0
    for suite in ElementTree.parse(results).getroot().iter("testsuite"):
        tests += int(suite.get("tests", 0))
        fails += int(suite.get("failures", 0)) + int(suite.get("errors", 0))
    return tests == 1 and fails == 0


def select_data(build: Path, fail: list):
    """The data files to merge: checked against the test list (module docstring, step 1)."""
    runs = expected_runs()
    have = {f.name: f for f in (build / "data").glob("*.dat")}
    files, dropped = [], []
    for name in sorted(set(have) - set(runs)):
        fail.append(f"data file {name} belongs to no test of the list (left from another run: "
                    f"remove {build / 'data'})")
    missing = sorted(set(runs) - set(have))
    for name in missing:
        fail.append(f"no data file {name}: that test did not run on a coverage build")
    for name in sorted(set(runs) & set(have)):
        f = have[name]
        stamp, results = (build / p for p in runs[name])
        if f.stat().st_size == 0:
            raise CoverageError(f"empty coverage data file {f}")
        if not stamp.is_file() or f.stat().st_mtime < stamp.stat().st_mtime:
            fail.append(f"data file {name} is older than its model ({stamp}): an earlier run")
        elif not passed(results) or results.stat().st_mtime < stamp.stat().st_mtime:
            dropped.append(name)
        else:
            files.append(f)
    print(f"test list: {len(runs)} simulation tests, {len(files)} data files kept, "
          f"{len(missing)} missing, {len(dropped)} of tests that did not pass left out")
    for name in dropped:
        print(f"  left out (test did not pass, or its results are of an earlier run): {name}")
    return files


def merge(build: Path, fail: list) -> Path:
    files = select_data(build, fail)
    if not files:
        for f in fail:
            print(f"COVERAGE FAIL: {f}")
        raise CoverageError(f"no coverage data files to merge in {build / 'data'}")
    for prefix in REQUIRED_PREFIXES:
        if not any(f.name.startswith(prefix) for f in files):
            fail.append(f"no data file {prefix}*.dat: that configuration did not run")
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise CoverageError("verilator_coverage is not on PATH")
    merged = build / "merged.dat"
    merged.unlink(missing_ok=True)
    subprocess.run([tool, "--write", str(merged)] + [str(f) for f in files], check=True)
    annotated = build / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run([tool, "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    print(f"merged {len(files)} data files into {merged}")
    return merged


def parse_key(key: str) -> dict:
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, sep, value = item.partition("\x02")
        if not sep:
            raise CoverageError(f"unparsed coverage key field {item!r}")
        fields[name] = value
    return fields


def read_points(merged: Path):
    points = []
    lines = merged.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        raise CoverageError(f"{merged}: not a Verilator coverage file")
    for n, text in enumerate(lines[1:], start=2):
        m = LINE_RE.match(text)
        if not m:
            raise CoverageError(f"{merged}:{n}: unparsed line {text[:80]!r}")
        fields = parse_key(m.group(1))
        for need in ("t", "f", "l"):
            if need not in fields:
                raise CoverageError(f"{merged}:{n}: point without field {need!r}")
        points.append((fields, int(m.group(2))))
    return points


def rtl_path(name: str):
    path = Path(name)
    if not path.is_absolute():
        path = (REPO / path).resolve()
    try:
        rel = path.resolve().relative_to(REPO)
    except ValueError:
        return None
    return rel.as_posix() if rel.parts[0] == "rtl" else None


def source_lines(spec: str):
    """The lines of a point's S field ("12", "4-5", "135,137-138")."""
    out = []
    for part in spec.split(","):
        lo, _, hi = part.partition("-")
        out += range(int(lo), int(hi or lo) + 1)
    return out


def cover_name(fields: dict) -> str:
    """module.label of a cover property, group::coverpoint.bin of a covergroup bin; every
    instance and parameter set of a module counts as one (Verilator names a parameterized copy
    of a module name__<parameters>)."""
    page = re.sub(r"__.*$", "", fields.get("page", "").split("/", 1)[-1])
    if fields["t"] == "covergroup":
        return f"{page}::{fields.get('h', '?')}"
    return f"{page}.{fields.get('o', '?')}"


class Exclusion:
    def __init__(self, n: int, text: str):
        parts = [p.strip() for p in text.split("|")]
        if len(parts) != 4 or not all(parts):
            raise CoverageError(f"{EXCLUSIONS.name}:{n}: expected 'kind | where | text on the "
                                f"line (or -) | reason', got {text!r}")
        self.n, self.kind, self.where, self.anchor, self.reason = n, *parts
        if self.kind not in ("line", "branch", "cover", "file"):
            raise CoverageError(f"{EXCLUSIONS.name}:{n}: kind {self.kind!r} is not line, "
                                "branch, cover or file")
        self.used = 0
        if self.kind == "cover":
            return
        if self.kind == "file":
            self.file = self.where
            src = REPO / self.file
            if not src.is_file() or self.anchor not in src.read_text():
                raise CoverageError(f"{EXCLUSIONS.name}:{n}: {self.file} is missing or does not "
                                    f"hold {self.anchor!r}")
            return
        loc, _, self.arm = self.where.partition(" ")
        file, sep, span = loc.rpartition(":")
        first, _, last = span.partition("-")
        if (not sep or not first.isdigit() or not (last or first).isdigit()
                or (self.arm and (self.kind != "branch" or last))):
            raise CoverageError(f"{EXCLUSIONS.name}:{n}: where {self.where!r} is not file:line, "
                                "file:first-last or (a branch) file:line arm")
        self.file, self.line, self.last = file, int(first), int(last or first)
        src = REPO / file
        if not src.is_file():
            raise CoverageError(f"{EXCLUSIONS.name}:{n}: {file} is missing")
        lines = src.read_text().splitlines()
        if self.line > len(lines) or self.anchor not in lines[self.line - 1]:
            raise CoverageError(f"{EXCLUSIONS.name}:{n}: {self.where} does not hold "
                                f"{self.anchor!r} (the source moved: update the line)")


def read_exclusions():
    out = []
    for n, text in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        text = text.strip()
        if text and not text.startswith("#"):
            out.append(Exclusion(n, text))
    return out


def declared_covers():
    """Cover properties (module.label) and covergroups of the bound checkers, from their source:
    each must appear in the data, so that one left out of every build reads as missed."""
    props, groups = {}, {}
    for src in sorted((REPO / "dv" / "sva").rglob("*.sv")):
        text = src.read_text()
        module = None
        for m in re.finditer(r"\bmodule\s+(\w+)|(\w+)\s*:\s*cover\s+property|"
                             r"\bcovergroup\s+(\w+)", text):
            if m.group(1):
                module = m.group(1)
            elif m.group(2):
                props[f"{module}.{m.group(2)}"] = src.relative_to(REPO).as_posix()
            else:
                groups[m.group(3)] = src.relative_to(REPO).as_posix()
    return props, groups


def main(build: Path) -> int:
    exclusions = read_exclusions()
    fail = []
    points = read_points(merge(build, fail))
    (build / "holes.txt").write_text("")
    lines = collections.defaultdict(list)   # (file, line) -> hit flags of the points listing it
    branches = collections.Counter()        # (file, line, column, arm) -> hits
    covers = collections.Counter()          # name -> hits
    cover_where = {}
    # An excluded branch point is dropped before the figures: it counts neither as a branch nor
    # as a point of the lines it lists.
    branch_ex = {}
    for ex in exclusions:
        if ex.kind == "branch":
            for line in range(ex.line, ex.last + 1):
                branch_ex[(ex.file, line, ex.arm)] = ex
    dropped = set()
    for fields, count in points:
        kind = fields["t"]
        if kind in ("user", "covergroup"):
            name = cover_name(fields)
            covers[name] += count
            cover_where[name] = f"{rtl_path(fields['f']) or Path(fields['f']).name}:{fields['l']}"
            continue
        if kind not in ("line", "branch"):
            raise CoverageError(f"coverage point of unknown type {kind!r}")
        file = rtl_path(fields["f"])
        if file is None:
            continue
        if kind == "branch":
            key = (file, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            ex = branch_ex.get(key[:2] + (key[3],)) or branch_ex.get(key[:2] + ("",))
            if ex is not None:
                if key not in dropped:
                    dropped.add(key)
                    ex.used += 1
                continue
            branches[key] += count
        for line in source_lines(fields.get("S", fields["l"])):
            lines[(file, line)].append((fields.get("n", ""), fields.get("o", ""), count))
    # Lines: a point seen in several instances is one point; the line is covered when each of
    # its points was hit in some instance.
    line_hit = {}
    for key, pts in lines.items():
        per_point = collections.Counter()
        for col, arm, count in pts:
            per_point[(col, arm)] += count
        line_hit[key] = all(c > 0 for c in per_point.values())

    props, groups = declared_covers()
    seen_groups = {name.split("::", 1)[0] for name in covers if "::" in name}
    for name, src in props.items():
        if name not in covers:
            covers[name] = 0
            cover_where[name] = f"{src} (in no build)"
    for group, src in groups.items():
        if group not in seen_groups:
            covers[f"{group}::(every bin)"] = 0
            cover_where[f"{group}::(every bin)"] = f"{src} (in no build)"

    seen_files = {f for f, _ in lines} | {k[0] for k in branches} | {k[0] for k in dropped}
    excluded = collections.Counter()
    for ex in exclusions:
        if ex.kind == "line":
            for line in range(ex.line, ex.last + 1):
                if (ex.file, line) in line_hit:
                    del line_hit[(ex.file, line)]
                    ex.used += 1
        elif ex.kind in ("branch", "file"):
            pass  # branch: dropped with the points above; file: checked with the unseen files
        else:
            if ex.where in covers:
                del covers[ex.where]
                ex.used += 1
        if ex.kind == "file":
            if ex.file in seen_files:
                raise CoverageError(f"{EXCLUSIONS.name}:{ex.n}: file {ex.file} has coverage "
                                    "data: exclude its lines or branches instead")
            continue
        if not ex.used and ex.kind != "cover" and ex.file not in seen_files:
            continue  # a file no build compiled: reported (and failed) as without data
        if not ex.used:
            raise CoverageError(f"{EXCLUSIONS.name}:{ex.n}: {ex.kind} {ex.where} matches no "
                                "coverage point")
        excluded[ex.kind] += ex.used

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), hit in line_hit.items():
        u = units[file.split("/")[1]]
        u[0] += hit
        u[1] += 1
    for (file, *_), count in branches.items():
        u = units[file.split("/")[1]]
        u[2] += count > 0
        u[3] += 1

    def pct(a, b):
        return 100.0 * a / b if b else 100.0

    print(f"\n{'unit':<8} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7}")
    tot = [0, 0, 0, 0]
    for unit in sorted(units):
        u = units[unit]
        tot = [a + b for a, b in zip(tot, u)]
        print(f"{unit:<8} {u[0]:>7}/{u[1]:<7} {pct(u[0], u[1]):>6.2f} "
              f"{u[2]:>7}/{u[3]:<7} {pct(u[2], u[3]):>6.2f}")
    line_pct, branch_pct = pct(tot[0], tot[1]), pct(tot[2], tot[3])
    print(f"{'rtl/':<8} {tot[0]:>7}/{tot[1]:<7} {line_pct:>6.2f} "
          f"{tot[2]:>7}/{tot[3]:<7} {branch_pct:>6.2f}")
    # A module file of rtl/ that no build compiled has no points: its lines would be left out of
    # the figures, so it fails the target (packages and interfaces hold no always blocks). Not
    # failed: a file named by a file exclusion (its reason is in the exclusions), and a module
    # without procedural code (continuous assignments and instances only, which Verilator gives
    # no points) that a file with data instantiates.
    seen = seen_files  # files with points, excluded ones included
    file_ex = {ex.file for ex in exclusions if ex.kind == "file"}
    seen_text = "\n".join((REPO / f).read_text() for f in sorted(seen))
    unseen, no_code = [], []
    for src in sorted((REPO / "rtl").rglob("*.sv")):
        rel, text = src.relative_to(REPO).as_posix(), src.read_text()
        m = re.search(r"^\s*module\s+(\w+)", text, re.M)
        if rel in seen or rel in file_ex or not m:
            continue
        code = re.sub(r"//[^\n]*", "", text)
        if (not re.search(r"\b(always|always_ff|always_comb|always_latch|initial)\b", code)
                and re.search(rf"^\s*{m.group(1)}\b", seen_text, re.M)):
            no_code.append(rel)
        else:
            unseen.append(rel)
    excluded["file"] = len(file_ex)
    if no_code:
        print(f"rtl/ module files without procedural code (no points): {', '.join(no_code)}")
    if unseen:
        by_unit = collections.Counter(f.split("/")[1] for f in unseen)
        print(f"rtl/ module files without coverage data: {len(unseen)} (" +
              ", ".join(f"{u} {n}" for u, n in sorted(by_unit.items())) + ")")
        with open(build / "holes.txt", "a") as holes:
            for f in unseen:
                holes.write(f"nodata {f}\n")
        fail.append(f"{len(unseen)} rtl/ files have no coverage data (not in any build run); "
                    "the figures above leave them out")
    print(f"excluded: {excluded['line']} lines, {excluded['branch']} branch points, "
          f"{excluded['cover']} cover points, {excluded['file']} files "
          f"({len(exclusions)} exclusions)")

    with open(build / "holes.txt", "a") as holes:
        for (file, line), hit in sorted(line_hit.items()):
            if not hit:
                holes.write(f"line {file}:{line}\n")
        for (file, line, col, arm), count in sorted(branches.items()):
            if not count:
                holes.write(f"branch {file}:{line}:{col} {arm}\n")
    missed_lines = collections.Counter(f.split("/")[1] for (f, _), h in line_hit.items() if not h)
    print("uncovered lines by unit: " + ", ".join(f"{u} {n}" for u, n in
                                                   sorted(missed_lines.items())))
    print(f"list of uncovered lines and branch points: {build / 'holes.txt'}")

    print(f"\ncover points: {sum(1 for c in covers.values() if c)} hit of {len(covers)}")
    for name in sorted(covers):
        print(f"  {'hit ' if covers[name] else 'MISS'} {covers[name]:>10}  {name}  "
              f"({cover_where[name]})")
    missed = sorted(n for n, c in covers.items() if not c)

    if line_pct < TARGET:
        fail.append(f"line coverage {line_pct:.2f} % is under {TARGET:.0f} %")
    if branch_pct < TARGET:
        fail.append(f"branch coverage {branch_pct:.2f} % is under {TARGET:.0f} %")
    if not covers:
        fail.append("no cover points in the data (not a --coverage-user build)")
    if missed:
        fail.append(f"{len(missed)} cover points missed (MISS above)")
    print()
    for f in fail:
        print(f"COVERAGE FAIL: {f}")
    if not fail:
        print(f"COVERAGE PASS: lines {line_pct:.2f} %, branches {branch_pct:.2f} %, "
              f"{len(covers)} cover points hit")
    return 1 if fail else 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    try:
        sys.exit(main(Path(sys.argv[1]).resolve()))
    except (CoverageError, subprocess.CalledProcessError, OSError) as e:
        print(f"COVERAGE FAIL: {e}")
        sys.exit(1)
