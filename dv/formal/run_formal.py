#!/usr/bin/env python3
"""Runs the SymbiYosys proofs of dv/formal (make formal), in parallel, one worker per core.

Usage: run_formal.py BUILD_DIR [--faults]

Every task of every .sby file here is one proof. A proof passes only when sby reports PASS;
FAIL, UNKNOWN, TIMEOUT, ERROR, a missing status file or a missing tool fail the run. One line
per proof: name, result, wall time. With --faults each line of faults.txt (proof, file, old
text, new text) is applied to a copy of that RTL file under BUILD_DIR/faults and its proof is
run on the copy; the fault must make the proof fail (a build error is not a catch). An optional
fifth field "depth N" runs that fault with a deeper base case than the proof's own depth.
"""
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
TOOLS = ["sby", "yosys", "yosys-abc", "yosys-smtbmc", "yices-smt2"]
# Wall-clock guard per proof: a proof not decided within it fails (TIMEOUT). The register
# crossing's proofs take about 250 s each on a quiet 8-core machine and run beside the tests in
# make ci, so the guard leaves them several times that.
TIMEOUT_S = 1800


def proofs():
    """(name, sby file, task or None) of every proof."""
    out = []
    for sby in sorted(HERE.glob("*.sby")):
        text = sby.read_text()
        m = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", text, re.M | re.S)
        tasks = [t.split()[0] for t in m.group(1).splitlines() if t.strip()] if m else []
        if tasks:
            out += [(f"{sby.stem}_{t}", sby, t) for t in tasks]
        else:
            out.append((sby.stem, sby, None))
    return out


def run_sby(name, sby, task, workdir):
    """Runs one proof in workdir; returns (status, seconds)."""
    start = time.monotonic()
    cmd = ["sby", "-f", "-d", str(workdir), str(sby)] + ([task] if task else [])
    log = workdir.parent / f"{workdir.name}.log"
    try:
        with open(log, "w") as f:
            subprocess.run(cmd, cwd=HERE, stdout=f, stderr=subprocess.STDOUT,
                           timeout=TIMEOUT_S, check=False)
        status_file = workdir / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        # abc pdr may find a failure and then fail to write its trace: sby says ERROR, and its
        # log says which engine returned FAIL.
        if status == "ERROR" and re.search(r"summary: engine_\d+ \(.*\) returned FAIL",
                                           log.read_text()):
            status = "FAIL"
    except subprocess.TimeoutExpired:
        status = "TIMEOUT"
    failed = sorted(set(re.findall(r"Assert failed in \S+: (\S+)", log.read_text())))
    return status, time.monotonic() - start, failed


def fault_sby(sby, rtl_rel, copy, depth=None):
    """A copy of the .sby whose [files] line for rtl_rel names the faulty copy instead (and
    whose depth is the given one)."""
    text = sby.read_text()
    if depth is not None:
        text, n = re.subn(r"^depth \d+$", f"depth {depth}", text, flags=re.M)
        if n != 1:
            raise ValueError(f"{sby.name} has no depth option to override")
    line = f"../../{rtl_rel}"
    if text.count(line + "\n") != 1:
        raise ValueError(f"{sby.name} does not list {line} once")
    new = copy.parent / sby.name
    new.write_text(text.replace(line + "\n", f"{copy.name} {copy}\n"))
    return new


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: run_formal.py BUILD_DIR [--faults]")
    build = Path(sys.argv[1]).resolve()
    faults = "--faults" in sys.argv[2:]
    missing = [t for t in TOOLS if shutil.which(t) is None]
    if missing:
        sys.exit(f"formal: missing tools: {' '.join(missing)}")
    build.mkdir(parents=True, exist_ok=True)
    jobs = []
    if not faults:
        for name, sby, task in proofs():
            jobs.append((name, sby, task, build / name, "PASS"))
    else:
        by_name = {n: (s, t) for n, s, t in proofs()}
        lines = [l for l in (HERE / "faults.txt").read_text().splitlines()
                 if l.strip() and not l.startswith("#")]
        for i, line in enumerate(lines):
            fields = [x.strip() for x in line.split("@@")]
            proof, rtl_rel, old, new = fields[:4]
            depth = int(fields[4].split()[1]) if len(fields) > 4 else None
            sby, task = by_name[proof]
            src = HERE.parent.parent / rtl_rel
            text = src.read_text()
            if text.count(old) != 1:
                sys.exit(f"fault {i}: '{old}' is not found exactly once in {rtl_rel}")
            fdir = build / "faults" / f"{i:02d}_{proof}"
            shutil.rmtree(fdir, ignore_errors=True)
            fdir.mkdir(parents=True)
            copy = fdir / src.name
            copy.write_text(text.replace(old, new))
            jobs.append((f"fault {i:02d} {proof}", fault_sby(sby, rtl_rel, copy, depth), task,
                         fdir / "run", "FAIL"))
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 1) as pool:
        futs = {pool.submit(run_sby, n, s, t, w): (n, want) for n, s, t, w, want in jobs}
        for fut in concurrent.futures.as_completed(futs):
            name, want = futs[fut]
            status, secs, asserts = fut.result()
            ok = status == want
            failed += not ok
            verdict = "" if ok else "  <-- expected " + want
            where = f"  ({' '.join(asserts)})" if asserts else ""
            print(f"{name:32s} {status:8s} {secs:7.1f} s{verdict}{where}", flush=True)
    print(f"formal: {len(jobs) - failed} of {len(jobs)} as expected")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
