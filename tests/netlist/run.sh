#!/usr/bin/env bash
# Runs netlist_tb.sv on a vox_scan gate netlist (first argument) in mode trip
# or reset_x (second) in Icarus with the ASAP7 cell models: zero-delay
# functional models, no SDF. Outputs go to the folder given third. Fails
# unless the PASS line and both FIGURE lines are printed.
set -euo pipefail
netlist=$1
mode=$2
out=$3
[ -n "${FLOW_HOME:-}" ] || { echo "FAIL: FLOW_HOME is not set"; exit 1; }
[ -s "$netlist" ] || { echo "FAIL: no netlist $netlist"; exit 1; }
case $mode in trip) name=netlist-test ;; reset_x) name=netlist-reset-x ;; *) echo "FAIL: mode $mode"; exit 1 ;; esac
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v "$cells"/empty.v)
mkdir -p "$out"
tb=$(dirname "$0")/netlist_tb.sv
# The models' specify blocks hold conditional edge paths that Icarus does not
# time ("sorry: ifnone"); no delays are simulated, so that is the only
# message allowed.
iverilog -g2012 -s netlist_tb -o "$out/$mode.vvp" "$tb" "$netlist" "${models[@]}" >"$out/$mode.build.log" 2>&1 \
  || { tail -n 20 "$out/$mode.build.log"; echo "FAIL $name: build"; exit 1; }
if grep -v 'sorry: ifnone with an edge-sensitive path is not supported' "$out/$mode.build.log" | grep -q .; then
  grep -v 'sorry: ifnone' "$out/$mode.build.log" | head -n 20
  echo "FAIL $name: unexpected compiler messages"
  exit 1
fi
timeout 600 vvp -n "$out/$mode.vvp" "+mode=$mode" >"$out/$mode.log" 2>&1 || true
grep -E '^(FIGURE|ERROR|PASS|FAIL)' "$out/$mode.log" || true
[ "$(grep -c '^FIGURE netlist' "$out/$mode.log")" -eq 2 ] || { echo "FAIL $name: FIGURE lines missing ($netlist)"; exit 1; }
grep -q "^PASS $name: 0 errors" "$out/$mode.log" || { echo "FAIL $name ($netlist)"; exit 1; }
echo "PASS $name ($(basename "$netlist"))"
