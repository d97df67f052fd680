#!/usr/bin/env bash
# Synthesizes a block (first argument, default vox_scan; build folder second,
# default build) with the OpenROAD flow on ASAP7 and times the netlist at the
# WC and BC corners: worst setup/hold slack per clock group and the cell
# count. Fails on a missing report or figure, a port or endpoint without
# constraint, or negative slack.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
block=${1:-vox_scan}
cd "$root"
work=$(realpath -m "${2:-build}")/orfs
config=$root/flow/${block}_config.mk
sdc=$root/constraints/$block.sdc
[ -f "$config" ] || { echo "FAIL: no $config"; exit 1; }
[ -f "$sdc" ] || { echo "FAIL: no $sdc"; exit 1; }
mkdir -p "$work"
# The flow's make must not inherit this make's command-line variables.
unset MAKEFLAGS MFLAGS MAKELEVEL
export TMPDIR=/tmp TERM=${TERM:-xterm}
orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work")
log=$work/synth-$block.log
(cd "$work" && "${orfs[@]}" synth) >"$log" 2>&1 || { tail -n 30 "$log"; exit 1; }

netlist=$work/results/asap7/$block/base/1_2_yosys.v
stat=$work/reports/asap7/$block/base/synth_stat.txt
[ -s "$netlist" ] || { echo "FAIL: no synthesized netlist"; exit 1; }
[ -s "$stat" ] || { echo "FAIL: no synth_stat.txt"; exit 1; }
# Yosys prints the total as "<count> <area> cells" in the top module's table.
cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {n=$1} END {print n}' "$stat")
[ -n "$cells" ] || { echo "FAIL: no cell count in $stat"; exit 1; }
echo "CELLS $block $cells"

for corner in WC BC; do
  libs=$(cd "$work" && "${orfs[@]}" --no-print-directory print-${corner}_LIB_FILES | sed -n "s/^${corner}_LIB_FILES: //p")
  [ -n "$libs" ] || { echo "FAIL: no $corner libraries"; exit 1; }
  export VOX_LIBS_$corner="$libs"
done
out=$(VOX_DESIGN=$block VOX_NETLIST=$netlist VOX_SDC=$sdc VOX_CORNERS="WC BC" \
  sta -no_init -exit "$root/flow/sta_report.tcl" 2>&1) || { echo "$out" | tail -n 20; exit 1; }
status=0
for corner in WC BC; do
  lines=$(echo "$out" | grep "^TIMING corner=$corner " || true)
  echo "$lines"
  # n clocks give n same-clock groups (setup and hold) and n(n-1) crossings
  # (setup): n(n+1) figures; a group without a timed path is a missing figure.
  clocks=$(echo "$lines" | sed -n 's/.* clocks=\([^ ]*\)$/\1/p' | tr ',' '\n' | grep -c . || true)
  [ "$clocks" -gt 0 ] || { echo "FAIL: $corner: no clock list"; exit 1; }
  want=$((clocks * (clocks + 1)))
  [ "$(echo "$lines" | grep -v 'group=from_' | grep -c 'slack_ps=')" -eq "$want" ] || { echo "FAIL: $corner: missing slack figures (want $want)"; status=1; }
  echo "$lines" | grep -q 'constraints_complete=1$' || { echo "FAIL: $corner: check_setup found unconstrained or broken timing"; status=1; }
  echo "$lines" | grep -q ' unconstrained_ports=none ' || { echo "FAIL: $corner: ports without a timed path"; status=1; }
  if echo "$lines" | grep -q 'slack_ps=-'; then echo "FAIL: $corner: negative slack"; status=1; fi
done
[ $status -eq 0 ] && echo "PASS synth-timing-$block" || echo "FAIL synth-timing-$block"
exit $status
