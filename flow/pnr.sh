#!/usr/bin/env bash
# Place and route of a block (first argument, default vox_scan; build folder
# second) with the stock OpenROAD flow on ASAP7 through finish, NUM_CORES
# threads (default 2); then sign-off STA of the routed netlist and SPEF at WC
# and BC, the routing check of the routed database, and flow/pnr_report.py
# with the block's VOX_CLOCK_PERIODS and VOX_SYNC_MODULES settings.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
block=${1:-vox_scan}
cd "$root"
work=$(realpath -m "${2:-build}")/orfs
config=$root/flow/${block}_config.mk
sdc=$root/constraints/$block.sdc
[ -f "$config" ] || { echo "FAIL: no $config"; exit 1; }
[ -f "$sdc" ] || { echo "FAIL: no $sdc"; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "FAIL: FLOW_HOME is not set"; exit 1; }
# The flow's make must not inherit this make's command-line variables.
unset MAKEFLAGS MFLAGS MAKELEVEL
export TMPDIR=/tmp TERM=${TERM:-xterm} NUM_CORES=${NUM_CORES:-2}
orfs=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work")
base=asap7/$block/base
# Always a fresh run of this block, so that every figure is from the current
# RTL and settings.
rm -rf "$work"/{results,logs,reports,objects}/"$base"
mkdir -p "$work"
log=$work/pnr-$block.log
start=$(date +%s)
(cd "$work" && "${orfs[@]}" finish) >"$log" 2>&1 || { tail -n 30 "$log"; echo "FAIL pnr-flow-$block: flow"; exit 1; }
elapsed=$(($(date +%s) - start))

results=$work/results/$base
out=$work/reports/$base/signoff
mkdir -p "$out"
for corner in WC BC; do
  libs=$(cd "$work" && "${orfs[@]}" --no-print-directory print-${corner}_LIB_FILES | sed -n "s/^${corner}_LIB_FILES: //p")
  [ -n "$libs" ] || { echo "FAIL: no $corner libraries"; exit 1; }
  export VOX_LIBS_$corner="$libs"
done
# Sign-off STA twice: all corners in one session as the flow reads them
# (sta.log, whose worst must equal the flow's own figure), and each corner
# alone with only its own libraries (sta_<corner>.log), since the shared
# session drops arcs that one corner's library has and the other's lacks.
# Inputs whose paths through asynchronous set and clear arcs get figures of
# their own (flow/sta_report.tcl).
setting() { (cd "$work" && "${orfs[@]}" --no-print-directory "print-$1" | sed -n "s/^$1: //p"); }
export VOX_ASYNC_INPUTS="$(setting VOX_ASYNC_INPUTS)"
sta_run() {
  VOX_DESIGN=$block VOX_NETLIST=$results/6_final.v VOX_SPEF=$results/6_final.spef VOX_SDC=$sdc \
    VOX_CORNERS="$1" sta -no_init -exit "$root/flow/sta_report.tcl" >"$out/$2.log" 2>&1 \
    || { tail -n 20 "$out/$2.log"; echo "FAIL pnr-flow-$block: STA $1"; exit 1; }
}
sta_run "WC BC" sta
sta_run WC sta_WC
sta_run BC sta_BC
VOX_ODB=$results/6_final.odb openroad -no_init -exit "$root/flow/pnr_check.tcl" >"$out/route_check.log" 2>&1 \
  || { tail -n 20 "$out/route_check.log"; echo "FAIL pnr-flow-$block: route check"; exit 1; }
python3 "$root/flow/pnr_report.py" "$work" "$block" "$out" "$(setting VOX_CLOCK_PERIODS)" \
  "$(setting VOX_SYNC_MODULES)" "$elapsed"
