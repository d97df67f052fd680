#!/usr/bin/env bash
# Takes vox_scan through the OpenROAD flow on ASAP7 up to clock-tree synthesis
# (with the flow's hold and setup repair) and prints the flow's own timing
# metrics after CTS; fails if a metric is missing or a slack is negative.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/orfs
mkdir -p "$work"
export TMPDIR=/tmp TERM=${TERM:-xterm}
(cd "$work" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/flow/config.mk" WORK_HOME="$work" cts) \
  >"$work/cts.log" 2>&1 || { tail -n 30 "$work/cts.log"; exit 1; }
metrics=$work/logs/asap7/vox_scan/base/4_1_cts.json
[ -s "$metrics" ] || { echo "FAIL: no CTS metrics ($metrics)"; exit 1; }
python3 - "$metrics" <<'PY'
import json, sys
metrics = json.load(open(sys.argv[1]))
keys = ["cts__timing__setup__ws", "cts__timing__hold__ws", "cts__timing__setup__tns",
        "cts__timing__hold__tns", "cts__timing__drv__setup_violation_count",
        "cts__timing__drv__hold_violation_count", "cts__design__instance__count__hold_buffer"]
missing = [key for key in keys if key not in metrics]
for key in keys:
    if key in metrics:
        print("CTS %s=%s" % (key, metrics[key]))
bad = missing or metrics["cts__timing__setup__ws"] < 0 or metrics["cts__timing__hold__ws"] < 0 \
    or metrics["cts__timing__drv__setup_violation_count"] or metrics["cts__timing__drv__hold_violation_count"]
print("FAIL cts-timing" + (" (missing %s)" % missing if missing else "") if bad else "PASS cts-timing")
sys.exit(1 if bad else 0)
PY
