#!/usr/bin/env bash
# Takes a block (first argument, default vox_scan; build folder second) through
# the OpenROAD flow on ASAP7 up to clock-tree synthesis, with the flow's hold
# and setup repair, and prints the flow's own timing metrics after CTS; fails
# if a metric is missing or a slack is negative.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
block=${1:-vox_scan}
cd "$root"
work=$(realpath -m "${2:-build}")/orfs
config=$root/flow/${block}_config.mk
[ -f "$config" ] || { echo "FAIL: no $config"; exit 1; }
mkdir -p "$work"
# The flow's make must not inherit this make's command-line variables.
unset MAKEFLAGS MFLAGS MAKELEVEL
export TMPDIR=/tmp TERM=${TERM:-xterm}
log=$work/cts-$block.log
(cd "$work" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" cts) \
  >"$log" 2>&1 || { tail -n 30 "$log"; exit 1; }
metrics=$work/logs/asap7/$block/base/4_1_cts.json
[ -s "$metrics" ] || { echo "FAIL: no CTS metrics ($metrics)"; exit 1; }
python3 - "$metrics" "$block" <<'PY'
import json, sys
metrics = json.load(open(sys.argv[1]))
block = sys.argv[2]
keys = ["cts__timing__setup__ws", "cts__timing__hold__ws", "cts__timing__setup__tns",
        "cts__timing__hold__tns", "cts__timing__drv__setup_violation_count",
        "cts__timing__drv__hold_violation_count", "cts__design__instance__count__hold_buffer"]
missing = [key for key in keys if key not in metrics]
for key in keys:
    if key in metrics:
        print("CTS %s=%s" % (key, metrics[key]))
bad = missing or metrics["cts__timing__setup__ws"] < 0 or metrics["cts__timing__hold__ws"] < 0 \
    or metrics["cts__timing__drv__setup_violation_count"] or metrics["cts__timing__drv__hold_violation_count"]
result = "FAIL" if bad else "PASS"
print("%s cts-timing-%s%s" % (result, block, " (missing %s)" % missing if missing else ""))
sys.exit(1 if bad else 0)
PY
