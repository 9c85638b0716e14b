#!/usr/bin/env bash
# Check of the RAM macro simulation models (dv/netlist) against the behavioural RAM wrappers:
# builds amp_nl_ram_tb with Verilator twice, with AMP_ASAP7_MACROS (the wrappers tile the macro
# models) and without it (the wrappers' own arrays), runs both on the same stimulus and fails
# unless their read data agree on every cycle they print (and they print some).
# Usage: dv/netlist/run_ram_check.sh [build folder], default build/netlist_ram.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/netlist_ram}" && cd "${1:-$root/build/netlist_ram}" && pwd)
models=("$root"/dv/netlist/amp_nl_*_1*.sv "$root"/dv/netlist/fake*.sv)
for view in macro model; do
  defines=()
  [ "$view" = macro ] && defines=(-DAMP_ASAP7_MACROS)
  rm -rf "$build/$view"
  verilator --binary --timing -Wall -Wno-fatal -j "${AMP_BUILD_JOBS:-2}" "${defines[@]}" \
    --top-module amp_nl_ram_tb --Mdir "$build/$view" -o sim \
    "$root/rtl/common/amp_ram_1p.sv" "$root/rtl/common/amp_ram_1r1w.sv" "${models[@]}" \
    "$root/dv/netlist/amp_nl_ram_tb.sv" >"$build/$view.build.log" 2>&1 ||
    { echo "run_ram_check: $view build failed (see $build/$view.build.log)" >&2; exit 1; }
  "$build/$view/sim" +out="$build/$view.raw" >"$build/$view.run.log" 2>&1
  sort -k1,1n -k2,2 "$build/$view.raw" >"$build/$view.txt"
done
lines=$(wc -l <"$build/model.txt")
[ "$lines" -gt 0 ] || { echo "run_ram_check: no read data printed" >&2; exit 1; }
if ! cmp -s "$build/model.txt" "$build/macro.txt"; then
  diff "$build/model.txt" "$build/macro.txt" >"$build/diff.txt" || true
  head -5 "$build/diff.txt" >&2
  echo "run_ram_check: FAIL: the macro models differ from the wrappers' arrays" >&2
  exit 1
fi
echo "run_ram_check: PASS: $lines read data values agree"
