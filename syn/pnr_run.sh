#!/usr/bin/env bash
# make pnr: layout of the bring-up configuration with the OpenROAD flow ($FLOW_HOME) on ASAP7,
# unit by unit through the flat-port tops syn/amp_syn_<unit>.sv (settings in syn/config.mk with
# AMP_CONFIG=bringup, constraints in syn/amp_top.sdc): the flow's synthesis, floorplan,
# placement, clock tree, global and detailed routing and final report, then syn/pnr_sta.tcl
# (routed netlist with extracted parasitics, slow and fast corners) and syn/pnr_report.py, which
# fails on an unrouted net, a router DRC violation, a negative setup or hold slack at either
# corner, or a report it cannot read. Every unit is run; the target fails if any unit fails.
# Usage: syn/pnr_run.sh [build folder] [unit ...]; default build/pnr and every unit, smallest
# first. The flow runs with NUM_CORES (default 2) threads.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-$root/build/pnr}" && cd "${1:-$root/build/pnr}" && pwd)
shift || true
units=("$@")
# Smallest first, by the cell counts of the server unit synthesis runs (synthesis page); the
# table builder last, as its synthesis has not finished.
[ ${#units[@]} -gt 0 ] || units=(csr enc tokbuf qm wdma seg dbg mlane ilane rdma htb)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow scripts folder}"
export TMPDIR=/tmp TERM=${TERM:-xterm} NUM_CORES=${NUM_CORES:-2}
status=0
for unit in "${units[@]}"; do
  work=$build/orfs_$unit
  nick=amp_${unit}_bu
  flow=(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk"
    AMP_ROOT="$root" AMP_UNIT="$unit" AMP_CONFIG=bringup WORK_HOME="$work")
  reports=$work/reports/asap7/$nick/base
  echo "== pnr $unit ($work)"
  rm -rf "$work"
  mkdir -p "$work"
  start=$(date +%s)
  if "${flow[@]}" synth && "${flow[@]}" route && "${flow[@]}" do-finish &&
    "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_sta.tcl" AMP_STA_OUT="$reports/amp_pnr_sta.txt"
  then
    echo "AMP_WALL_S $(($(date +%s) - start))" >>"$reports/amp_pnr_sta.txt"
    python3 "$root/syn/pnr_report.py" "$work" "$nick" || status=1
  else
    echo "pnr $unit: the flow failed after $(($(date +%s) - start)) s (logs in $work/logs)" >&2
    status=1
  fi
done
exit $status
