#!/usr/bin/env bash
# make synth: synthesis of the server configuration with the OpenROAD flow ($FLOW_HOME) on ASAP7
# (settings in syn/config.mk, constraints in syn/amp_top.sdc), static timing at the slow corner
# (syn/sta.tcl) and the summary of the reports (syn/synth_report.py). Fails when a step fails or
# a report section is missing or cannot be read.
# Usage: syn/run_synth.sh [build folder], default build/synth; AMP_UNIT=<unit> in the environment
# synthesizes that unit alone (syn/config.mk), AMP_CONFIG=bringup the bring-up configuration.
# The flow runs with NUM_CORES (default 2) threads.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/synth}" && cd "${1:-$root/build/synth}" && pwd)
work=$build/orfs${AMP_UNIT:+_$AMP_UNIT}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts folder}"
export TMPDIR=/tmp TERM=${TERM:-xterm} NUM_CORES=${NUM_CORES:-2}
unit=${AMP_UNIT:-}
nick=amp${unit:+_$unit}
[ "${AMP_CONFIG:-server}" != bringup ] || nick=${nick}_bu
flow=(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk"
  AMP_ROOT="$root" AMP_UNIT="$unit" AMP_CONFIG="${AMP_CONFIG:-server}" WORK_HOME="$work")
rm -rf "$work"
mkdir -p "$work"
"${flow[@]}" synth
reports=$work/reports/asap7/$nick/base
"${flow[@]}" run RUN_SCRIPT="$root/syn/sta.tcl" AMP_STA_OUT="$reports/amp_sta.txt"
python3 "$root/syn/synth_report.py" "$reports/synth_stat.txt" "$reports/amp_sta.txt" \
  "${unit:+amp_syn_$unit}"
