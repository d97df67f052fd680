#!/usr/bin/env bash
# Runs a block's ports-only netlist testbench (block first: vox_scan, vox_fmon
# or vox_xchk) on its gate netlist (second) in mode test or reset_x (third) in
# Icarus with the ASAP7 cell models: zero-delay functional models, no SDF.
# Outputs go to the folder given fourth. Fails unless the PASS line and every
# FIGURE line of the testbench are printed.
set -euo pipefail
block=$1
netlist=$2
mode=$3
out=$4
[ -n "${FLOW_HOME:-}" ] || { echo "FAIL: FLOW_HOME is not set"; exit 1; }
[ -s "$netlist" ] || { echo "FAIL: no netlist $netlist"; exit 1; }
# Per block: testbench file and top, vox_scan's name for the test mode, and
# the number of FIGURE lines the testbench prints.
case $block in
  vox_scan) tb=netlist_tb test_mode=trip figures=2 ;;
  vox_fmon) tb=fmon_netlist_tb test_mode=test figures=2 ;;
  vox_xchk) tb=xchk_netlist_tb test_mode=test figures=2 ;;
  *) echo "FAIL: no netlist testbench for block $block"; exit 1 ;;
esac
case $mode in
  test) name=netlist-test plusarg=$test_mode ;;
  reset_x) name=netlist-reset-x plusarg=reset_x ;;
  *) echo "FAIL: mode $mode"; exit 1 ;;
esac
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v "$cells"/empty.v)
mkdir -p "$out"
# The models' specify blocks hold conditional edge paths that Icarus does not
# time ("sorry: ifnone"); no delays are simulated, so that is the only
# message allowed.
iverilog -g2012 -s "$tb" -o "$out/$mode.vvp" "$(dirname "$0")/$tb.sv" "$netlist" "${models[@]}" \
  >"$out/$mode.build.log" 2>&1 || { tail -n 20 "$out/$mode.build.log"; echo "FAIL $name-$block: build"; exit 1; }
if grep -v 'sorry: ifnone with an edge-sensitive path is not supported' "$out/$mode.build.log" | grep -q .; then
  grep -v 'sorry: ifnone' "$out/$mode.build.log" | head -n 20
  echo "FAIL $name-$block: unexpected compiler messages"
  exit 1
fi
timeout 600 vvp -n "$out/$mode.vvp" "+mode=$plusarg" >"$out/$mode.log" 2>&1 || true
grep -E '^(FIGURE|ERROR|PASS|FAIL)' "$out/$mode.log" || true
[ "$(grep -c '^FIGURE netlist' "$out/$mode.log")" -eq "$figures" ] \
  || { echo "FAIL $name-$block: $figures FIGURE lines expected ($netlist)"; exit 1; }
grep -q "^PASS $name: 0 errors" "$out/$mode.log" || { echo "FAIL $name-$block ($netlist)"; exit 1; }
echo "PASS $name-$block ($(basename "$netlist"))"
