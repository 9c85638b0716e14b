#!/usr/bin/env python3
"""Sign-off check of one routed unit (make pnr): reads the lines syn/pnr_sta.tcl wrote, the
detailed router's final DRC report and its metrics, prints the unit's figures (cells, area,
utilisation, worst setup and hold slack per corner, DRC count, unrouted nets, wall time) and
exits non-zero on an unrouted net, a router DRC violation, a negative setup or hold slack at a
corner, a corner of the flow settings without figures, a port without a delay, or a report
that is missing or has a line it cannot read.

Usage: pnr_report.py <flow work folder> <design nickname>
"""

import json
import re
import sys
from pathlib import Path

CORNERS_REQUIRED = ("WC", "BC")
CHECKS = ("setup", "hold")


def parse_sta(path):
    """The AMP_ lines of syn/pnr_sta.tcl; every line must be one of them."""
    fig = {"slack": {}, "clocks": {}, "unrouted_nets": [], "unconstrained_ports": []}
    ended = False
    for num, line in enumerate(path.read_text().splitlines(), start=1):
        try:
            ended = parse_line(fig, line, ended)
        except ValueError as exc:
            raise ValueError(f"{path}:{num}: cannot read {line!r} ({exc})") from None
    if not ended:
        raise ValueError(f"{path}: no AMP_END line (the timing script did not finish)")
    for k in ("design", "corners", "cells", "area", "unrouted", "unconstrained", "wall_s"):
        if k not in fig:
            raise ValueError(f"{path}: no {k} line")
    if not fig["clocks"]:
        raise ValueError(f"{path}: no clock")
    return fig


def parse_line(fig, line, ended):
    """One line into fig; returns whether AMP_END has been read."""
    f = line.split()
    key = f[0] if f else ""
    if key == "AMP_DESIGN" and len(f) == 2:
        fig["design"] = f[1]
    elif key == "AMP_CORNERS" and len(f) >= 2:
        fig["corners"] = f[1:]
    elif key == "AMP_CLOCK" and len(f) == 3:
        fig["clocks"][f[1]] = float(f[2])
    elif key == "AMP_CELLS" and len(f) == 3:
        fig["cells"], fig["macros"] = int(f[1]), int(f[2])
    elif key == "AMP_AREA":
        m = re.fullmatch(r"AMP_AREA Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.", line)
        if not m:
            raise ValueError("not the area line of report_design_area")
        fig["area"], fig["util"] = float(m.group(1)), float(m.group(2))
    elif key == "AMP_UNROUTED" and len(f) == 2:
        fig["unrouted"] = int(f[1])
    elif key == "AMP_UNROUTED_NET" and len(f) == 2:
        fig["unrouted_nets"].append(f[1])
    elif key == "AMP_UNCONSTRAINED" and len(f) == 3:
        fig["unconstrained"], fig["no_path_ports"] = int(f[1]), int(f[2])
    elif key == "AMP_UNCONSTRAINED_PORT" and len(f) == 2:
        fig["unconstrained_ports"].append(f[1])
    elif key == "AMP_SLACK" and len(f) == 4 and f[3] == "none":
        fig["slack"][(f[1], f[2])] = None
    elif key == "AMP_SLACK" and len(f) == 7 and f[2] in CHECKS:
        fig["slack"][(f[1], f[2])] = (float(f[3]), int(f[4]), f[5], f[6])
    elif key == "AMP_END" and len(f) == 1:
        ended = True
    elif key == "AMP_WALL_S" and len(f) == 2 and ended:
        fig["wall_s"] = int(f[1])
    else:
        raise ValueError("unknown line")
    return ended


def drc_count(rpt):
    """Violations in the detailed router's final report (one 'violation type:' line each); the
    router writes the file also when it is clean, so a missing file is a failure."""
    return sum(1 for line in rpt.read_text().splitlines()
               if re.match(r"\s*violation type:", line))


def route_metric(path):
    """The router's own count of violations left, from its metrics file."""
    data = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in data:
        raise ValueError(f"{path}: no {key}")
    return int(data[key])


def main():
    if len(sys.argv) != 3:
        print(__doc__, file=sys.stderr)
        return 2
    work, nick = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / nick / "base"
    logs = work / "logs" / "asap7" / nick / "base"
    errors = []
    try:
        fig = parse_sta(reports / "amp_pnr_sta.txt")
        drc = drc_count(reports / "5_route_drc.rpt")
        drc_metric = route_metric(logs / "5_2_route.json")
    except (OSError, ValueError) as exc:
        print(f"pnr_report {nick}: FAIL: {exc}", file=sys.stderr)
        return 1

    if drc != drc_metric:
        errors.append(f"DRC report lists {drc} violations, the router's metrics {drc_metric}")
    if drc or drc_metric:
        errors.append(f"{max(drc, drc_metric)} router DRC violations")
    if fig["unrouted"]:
        errors.append(f"{fig['unrouted']} unrouted nets: {' '.join(fig['unrouted_nets'])}")
    if fig["unconstrained"]:
        errors.append(f"{fig['unconstrained']} ports without a delay: "
                      f"{' '.join(fig['unconstrained_ports'])}")
    for corner in CORNERS_REQUIRED:
        if corner not in fig["corners"]:
            errors.append(f"corner {corner} not in the flow's corners")
    cols = []
    for corner in fig["corners"]:
        for check in CHECKS:
            s = fig["slack"].get((corner, check))
            if s is None:
                errors.append(f"{corner} {check}: no timing path")
                cols.append(f"{corner} {check} none")
                continue
            slack, nfail, start, end = s
            cols.append(f"{corner} {check} {slack:+.1f} ps ({nfail} failing)")
            if slack < 0 or nfail:
                errors.append(f"{corner} {check} slack {slack:+.1f} ps, {nfail} failing end "
                              f"points, worst {start} -> {end}")

    clocks = ", ".join(f"{c} {p:.0f} ps" for c, p in sorted(fig["clocks"].items()))
    print(f"pnr {fig['design']}: cells {fig['cells']} (macros {fig['macros']}), area "
          f"{fig['area']:.1f} um^2, utilisation {fig['util']:.1f} %, clocks {clocks}")
    print(f"pnr {fig['design']}: " + "; ".join(cols))
    print(f"pnr {fig['design']}: DRC {drc}, unrouted nets {fig['unrouted']}, ports without a "
          f"delay {fig['unconstrained']} (on no path {fig['no_path_ports']}), wall time "
          f"{fig['wall_s']} s")
    for e in errors:
        print(f"pnr {fig['design']}: FAIL: {e}", file=sys.stderr)
    if not errors:
        print(f"pnr {fig['design']}: PASS")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
