#!/usr/bin/env python3
"""Summary of a make synth run: cells and RAM macro bits per unit (from the flow's synth_stat.txt,
hierarchical) and the slow-corner timing lines written by syn/sta.tcl, for each of its views
(raw netlist, after pre-placement buffering). Exits non-zero when a section is missing or a line
cannot be read.

Usage: synth_report.py <synth_stat.txt> <amp_sta.txt> [top module, default amp_top]
"""

import re
import sys
from collections import defaultdict

TOP = sys.argv[3] if len(sys.argv) > 3 and sys.argv[3] else "amp_top"
# Fake SRAM and register-file macros name their size: fakeram7_256x256, fakeregfile_128x64.
MACRO_RE = re.compile(r"^fake(?:ram7?|regfile)_(\d+)x(\d+)$")


def fail(msg):
    print(f"synth_report: {msg}", file=sys.stderr)
    sys.exit(1)


def parse_stat(path):
    """Module name -> {cell or submodule type: count}, local to the module."""
    mods = {}
    cur = None
    section = None
    with open(path) as fh:
        for line in fh:
            line = line.rstrip("\n")
            m = re.match(r"^=== (.+) ===$", line)
            if m:
                name = m.group(1)
                cur = None if name == "design hierarchy" else mods.setdefault(name, {})
                section = None
                continue
            if cur is None:
                continue
            m = re.match(r"^\s+(\d+)\s+(?:[-\d.eE+]+\s+)?(cells|submodules)$", line)
            if m:
                section = m.group(2)
                continue
            m = re.match(r"^\s+(\d+)\s+(?:[-\d.eE+]+\s+)?  (\S+)$", line)
            if m and section:
                cur[m.group(2)] = cur.get(m.group(2), 0) + int(m.group(1))
                continue
            section = None
    if TOP not in mods:
        fail(f"{path}: no section for {TOP}")
    return mods


def totals(mods, name, memo):
    """(cells, macro bits, macros) of a module including its submodules; macros count as cells."""
    if name in memo:
        return memo[name]
    cells = bits = macros = 0
    for typ, n in mods[name].items():
        if typ in mods:
            c, b, k = totals(mods, typ, memo)
            cells, bits, macros = cells + n * c, bits + n * b, macros + n * k
            continue
        cells += n
        m = MACRO_RE.match(typ)
        if m:
            bits += n * int(m.group(1)) * int(m.group(2))
            macros += n
    memo[name] = (cells, bits, macros)
    return memo[name]


def unit_of(module):
    """(unit, instance) of a module kept below the top, from the instance path the flow puts in
    its name: amp_mlane_cmp$amp_top.g_clane[0].u_mlane.u_cmp -> ("mlane", "g_clane[0].u_mlane").
    The unit is the first u_<name> instance below the top, with the generate blocks above it."""
    path = module.split("$", 1)[1].split(".") if "$" in module else []
    if len(path) < 2 or path[0] != TOP:
        return None
    for k, part in enumerate(path[1:], start=1):
        if part.startswith("u_"):
            return part[2:], ".".join(path[1:k + 1])
    return None


def report_units(mods):
    memo = {}
    per_unit = defaultdict(lambda: [set(), 0, 0, 0])  # unit -> [instances, cells, bits, macros]
    own = 0
    for typ, n in mods[TOP].items():
        if typ not in mods:
            own += n
            continue
        u = unit_of(typ)
        if u is None:
            fail(f"cannot tell the unit of module {typ}")
        c, b, k = totals(mods, typ, memo)
        e = per_unit[u[0]]
        e[0].add(u[1])
        e[1], e[2], e[3] = e[1] + n * c, e[2] + n * b, e[3] + n * k
    if not per_unit:
        fail("no unit below the top: the hierarchy was flattened")
    all_cells, all_bits, all_macros = totals(mods, TOP, memo)
    print("== cells and RAM macro bits per unit (per instance; macros count as cells)")
    print(f"{'unit':<12}{'instances':>10}{'cells':>12}{'macros':>8}{'RAM bits':>12}")
    for name in sorted(per_unit):
        inst, c, b, k = per_unit[name]
        n = len(inst)
        print(f"{name:<12}{n:>10}{c // n:>12}{k // n:>8}{b // n:>12}")
    print(f"{'top (own)':<12}{'':>10}{own:>12}")
    print(f"{'total':<12}{'':>10}{all_cells:>12}{all_macros:>8}{all_bits:>12}")


def unit_of_pin(pin):
    """Unit instance of an end point: the path down to the first u_<name> instance, with the
    generate blocks above it (g_clane[0].u_mlane); a port is "port"."""
    parts = re.split(r"[./]", pin)
    for k, part in enumerate(parts[:-1]):
        if part.startswith("u_"):
            return ".".join(parts[:k + 1])
    return "port" if "/" not in pin else "top"


# Reset registers: one per unit at the top (csr_rst_q, mlane_rst_q[0], ...), the boundary
# register of a unit run's flat-port top (rst_q); the flow names a flop after its register.
RESET_REG_RE = re.compile(r"^(\w+_rst_q(\[\d+\])?|rst_q)\$")


def from_reset(start):
    """A path from the synchronized reset (its synchronizer, a reset register, or the reset port
    of a unit run): the reset nets have no buffer tree before placement."""
    return ("_rst_sync." in start or start in ("rst_ni", "core_rst_ni", "reg_rst_ni")
            or RESET_REG_RE.match(start) is not None)


def report_fails(fails):
    """Failing end points per unit instance: count, worst slack and its path; paths from the
    reset apart."""
    per = {}
    for slack, start, end in fails:
        u = unit_of_pin(end)
        if from_reset(start):
            u = "(from reset) " + u
        n, worst = per.get(u, (0, None))
        if worst is None or slack < worst[0]:
            worst = (slack, start, end)
        per[u] = (n + 1, worst)
    print("== failing end points per unit instance: count, worst slack ps, its path")
    if not per:
        print("none")
    for u, (n, (slack, start, end)) in sorted(per.items(), key=lambda kv: kv[1][1][0]):
        print(f"{u:<24}{n:>8}{slack:>10.1f}  {start} -> {end}")


def register_of(pin):
    """A start or end point without bit indices and the flop's cell suffix, so that the bits of
    one register or one RAM's pins fall together: u_sel/m_cap_q[3]$_DFFE_PP_/Q -> u_sel/m_cap_q,
    .../g_row[0].g_col[0].u_macro/raddr_in[0] -> .../g_row[*].g_col[*].u_macro/raddr_in."""
    name = re.sub(r"\$_[A-Z0-9_]+_(/\w+)?$", "", pin)
    name = re.sub(r"\[\d+\]$", "", name)
    return re.sub(r"\[\d+\]", "[*]", name)


def report_paths(paths):
    """The worst paths (one per end point, as sta.tcl lists them), grouped by start and end
    register: end points, worst slack, logic levels and full names of the worst path."""
    groups = {}
    for slack, start, end, levels in paths:
        key = (register_of(start), register_of(end))
        n, worst = groups.get(key, (0, None))
        if worst is None or slack < worst[0]:
            worst = (slack, start, end, levels)
        groups[key] = (n + 1, worst)
    print(f"== worst paths ({len(paths)} end points, grouped by start and end register): "
          "end points, worst slack ps, logic levels, worst path")
    for (start, end), (n, (slack, ws, we, levels)) in sorted(
            groups.items(), key=lambda kv: kv[1][1][0])[:25]:
        print(f"{n:>6}{slack:>10.1f}{levels:>5}  {ws} -> {we}")


VIEWS = ("raw", "buffered")


def report_view(path, view, lines, clocks_named):
    """One timing view of sta.tcl: worst slack per clock, crossings, worst paths, failing end
    points per unit; fails when a line is unreadable, a section is missing or a clock untimed."""
    seen = set()
    fails = []
    paths = []
    wns_clocks = set()
    print(f"== timing, view {view} (setup, data pins only, before placement)")
    for f in lines:
        key = f[0]
        if key == "AMP_WNS":
            if len(f) == 3 and f[2] == "none":
                fail(f"{path}: no timed path for clock {f[1]} in view {view}")
            if len(f) != 6:
                fail(f"{path}: unreadable line {' '.join(f)}")
            wns_clocks.add(f[1])
            print(f"clock {f[1]:<9} worst slack {float(f[2]):>9.1f} ps, "
                  f"{int(f[3])} failing endpoints; {f[4]} -> {f[5]}")
        elif key == "AMP_CDC":
            if len(f) == 2 and f[1] == "none":
                if "reg_clk" in clocks_named:
                    fail(f"{path}: no clock-domain crossing exception was timed in view {view}")
                print("crossings: none (one clock)")
            elif len(f) != 5:
                fail(f"{path}: unreadable line {' '.join(f)}")
            else:
                print(f"crossings (set_max_delay): {int(f[2])} endpoints, worst slack "
                      f"{float(f[1]):.1f} ps; {f[3]} -> {f[4]}")
        elif key == "AMP_PATH":
            if len(f) != 5:
                fail(f"{path}: unreadable line {' '.join(f)}")
            paths.append((float(f[1]), f[2], f[3], int(f[4])))
        elif key == "AMP_FAIL":
            if len(f) != 4:
                fail(f"{path}: unreadable line {' '.join(f)}")
            fails.append((float(f[1]), f[2], f[3]))
        else:
            fail(f"{path}: unreadable line {' '.join(f)}")
        seen.add(key)
    for key in ("AMP_WNS", "AMP_CDC", "AMP_PATH"):
        if key not in seen:
            fail(f"{path}: section {key} missing in view {view}")
    report_paths(paths)
    report_fails(fails)
    return wns_clocks


def report_timing(path):
    with open(path) as fh:
        lines = [ln.split() for ln in fh if ln.strip()]
    clocks_named = None
    corner = None
    views = {}
    cur = None
    for k, f in enumerate(lines):
        key = f[0]
        if key == "AMP_CORNER" and cur is None and len(f) == 2:
            corner = f[1]
        elif key == "AMP_CLOCKS" and cur is None:
            clocks_named = set(f[1:])
        elif key == "AMP_VIEW" and len(f) == 2 and f[1] in VIEWS and f[1] not in views:
            cur = f[1]
            views[cur] = []
        elif key == "AMP_END":
            if k != len(lines) - 1:
                fail(f"{path}: lines after AMP_END")
        elif cur is not None:
            views[cur].append(f)
        else:
            fail(f"{path}: unreadable line {' '.join(f)}")
    if corner is None or clocks_named is None or not lines or lines[-1][0] != "AMP_END":
        fail(f"{path}: section AMP_CORNER, AMP_CLOCKS or AMP_END missing")
    print(f"corner {corner}")
    # The whole design and the register unit's top have both clocks; every other unit one.
    expected = {"core_clk", "reg_clk"} if TOP in ("amp_top", "amp_syn_csr") else {"core_clk"}
    for view in VIEWS:
        if view not in views:
            fail(f"{path}: view {view} missing")
        clocks = report_view(path, view, views[view], clocks_named)
        if clocks != expected or clocks_named != expected:
            fail(f"{path}: clocks {sorted(clocks_named)} timed {sorted(clocks)} in view {view}, "
                 f"expected {sorted(expected)}")


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: synth_report.py <synth_stat.txt> <amp_sta.txt> [top module]")
    report_units(parse_stat(sys.argv[1]))
    report_timing(sys.argv[2])


if __name__ == "__main__":
    main()
