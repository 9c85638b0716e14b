#!/usr/bin/env bash
# Lint of the flat-port unit tops syn/amp_syn_<unit>.sv (unit-by-unit synthesis), which make
# lint's top-level runs do not elaborate: slang and Verilator -Wall on each top with the
# design's file list (waivers lint/*.vlt and syn/syn.vlt), and Verible's format check.
# Fails on the first top that does not pass. Usage: syn/lint_tops.sh [unit ...], default all.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  for f in syn/amp_syn_*.sv; do
    u=${f#syn/amp_syn_}
    units+=("${u%.sv}")
  done
fi
for u in "${units[@]}"; do
  top=syn/amp_syn_$u.sv
  echo "== $top"
  slang --top "amp_syn_$u" -f rtl/top/amp_top.f "$top" --error-limit 50 -q
  verilator --lint-only -Wall --top-module "amp_syn_$u" lint/*.vlt syn/syn.vlt \
    -f rtl/top/amp_top.f "$top"
  verible-verilog-format --flagfile=lint/verible.flags --verify "$top" >/dev/null 2>&1 ||
    { echo "not formatted: $top"; exit 1; }
done
