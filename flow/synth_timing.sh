#!/usr/bin/env bash
# Synthesizes vox_scan with the OpenROAD flow on ASAP7 and times the netlist
# at the slow (WC) and fast (BC) corners. Prints worst setup/hold slack per
# clock and the cell count; fails if any report or figure is missing.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/orfs
mkdir -p "$work"
export TMPDIR=/tmp TERM=${TERM:-xterm}
orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/flow/config.mk" WORK_HOME="$work")
(cd "$work" && "${orfs[@]}" synth) >"$work/synth.log" 2>&1 || { tail -n 30 "$work/synth.log"; exit 1; }

netlist=$work/results/asap7/vox_scan/base/1_2_yosys.v
stat=$(ls "$work"/reports/asap7/vox_scan/base/synth_stat.txt 2>/dev/null || true)
[ -s "$netlist" ] || { echo "FAIL: no synthesized netlist"; exit 1; }
[ -n "$stat" ] || { echo "FAIL: no synth_stat.txt"; exit 1; }
# Yosys prints the total as "<count> <area> cells" in the top module's table.
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {n=$1} END {print n}' "$stat")
[ -n "$cells" ] || { echo "FAIL: no cell count in $stat"; exit 1; }
echo "CELLS $cells"

status=0
for corner in WC BC; do
  libs=$(cd "$work" && "${orfs[@]}" --no-print-directory print-${corner}_LIB_FILES | sed -n "s/^${corner}_LIB_FILES: //p")
  [ -n "$libs" ] || { echo "FAIL: no $corner libraries"; exit 1; }
  out=$(VOX_NETLIST=$netlist VOX_SDC=$root/constraints/vox_scan.sdc VOX_LIBS="$libs" VOX_CORNER=$corner \
    sta -no_init -exit "$root/flow/sta_report.tcl" 2>&1) || { echo "$out" | tail -n 20; exit 1; }
  lines=$(echo "$out" | grep '^TIMING' || true)
  echo "$lines"
  [ "$(echo "$lines" | grep -c 'slack_ps=')" -eq 6 ] || { echo "FAIL: $corner: missing slack figures"; status=1; }
  echo "$lines" | grep -q 'constraints_complete=1$' || { echo "FAIL: $corner: check_setup found unconstrained or broken timing"; status=1; }
  if echo "$lines" | grep -q 'slack_ps=-'; then status=1; fi
done
[ $status -eq 0 ] && echo "PASS synth-timing" || echo "FAIL synth-timing"
exit $status
