#!/usr/bin/env bash
# Runs one simulation binary once per seed; passes only if every run exits 0
# within its time limit and prints a line starting with PASS. Prints each
# run's FIGURE lines (measured figures and their targets).
# Arguments: binary, log folder, time limit (s), seeds, then -- and extra args.
# A seed written N:xfail is a known failure listed in the README's known
# issues: it still runs and prints its result, XFAIL or XPASS, and does not
# fail the target.
set -u
bin=$1 logdir=$2 limit=$3
shift 3
seeds=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do seeds+=("$1"); shift; done
[ "${1:-}" = "--" ] && shift
mkdir -p "$logdir"
[ ${#seeds[@]} -gt 0 ] || { echo "FAIL $bin: no seeds"; exit 1; }
status=0
for entry in "${seeds[@]}"; do
  seed=${entry%%:*}
  known_failure=0
  [ "$entry" != "$seed" ] && [ "${entry#*:}" = xfail ] && known_failure=1
  log=$logdir/seed_$seed.log
  timeout "$limit" "$bin" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" "$@" >"$log" 2>&1
  rc=$?
  passed=0
  if [ $rc -eq 0 ] && grep -q '^PASS' "$log"; then passed=1; fi
  if [ $known_failure -eq 1 ]; then
    if [ $passed -eq 1 ]; then
      echo "XPASS $(basename "$bin") seed=$seed: a known failure passed; update the known issues"
    else
      echo "XFAIL $(basename "$bin") seed=$seed rc=$rc: known failure, listed in the README (log: $log)"
    fi
  elif [ $passed -eq 1 ]; then
    echo "PASS $(basename "$bin") seed=$seed"
    # Measured figures beside their targets; the test itself fails on a miss.
    grep '^FIGURE' "$log" | sed 's/^/  /'
  else
    echo "FAIL $(basename "$bin") seed=$seed rc=$rc (log: $log)"
    tail -n 20 "$log"
    status=1
  fi
done
exit $status
