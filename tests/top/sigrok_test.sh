#!/usr/bin/env bash
# Second opinion on the TAP: the harness runs a fixed pin sequence and writes a
# VCD of the TAP pins; sigrok-cli's JTAG decoder must find the reference
# model's state sequence in it, and the spec's scan-out values.
# Arguments: harness binary, sequence file, output folder, seed.
set -u
bin=$1 sequence=$2 out=$3 seed=$4
limit_s=60

fail() {
  echo "FAIL top-sigrok: $*"
  exit 1
}

command -v sigrok-cli >/dev/null || fail "sigrok-cli not found on PATH"
[ -x "$bin" ] || fail "harness $bin not built"
[ -r "$sequence" ] || fail "sequence $sequence not readable"
mkdir -p "$out"
vcd=$out/tap_pins.vcd
model_states=$out/model_states.txt
model_tdo=$out/model_tdo.txt
decoded=$out/decoded.txt
rm -f "$vcd" "$model_states" "$model_tdo" "$decoded" "$out"/decoded_*.txt

timeout "$limit_s" "$bin" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" \
  --script "$sequence" --vcd "$vcd" --states "$model_states" --tdo "$model_tdo" \
  >"$out/harness.log" 2>&1
rc=$?
if [ $rc -ne 0 ] || ! grep -q '^PASS' "$out/harness.log"; then
  tail -n 20 "$out/harness.log"
  fail "harness rc=$rc (log: $out/harness.log)"
fi
for file in "$vcd" "$model_states" "$model_tdo"; do
  [ -s "$file" ] || fail "harness wrote no $file"
done

timeout "$limit_s" sigrok-cli -i "$vcd" -I vcd -P jtag:tdi=tdi:tdo=tdo:tck=tck:tms=tms \
  -A jtag=states:bitstrings-tdo >"$decoded" 2>"$out/sigrok.err"
rc=$?
[ $rc -eq 0 ] || { cat "$out/sigrok.err"; fail "sigrok-cli rc=$rc"; }
[ -s "$decoded" ] || fail "sigrok-cli printed nothing (stderr: $out/sigrok.err)"

# Every decoder line is a TAP state or a TDO bitstring; anything else fails.
awk -v states="$out/decoded_states.txt" -v tdo="$out/decoded_tdo.txt" '
  /^jtag-1: [A-Z12]+(-[A-Z12]+)*(\/[A-Z]+)?$/ { print $2 > states; next }
  /^jtag-1: (IR|DR) TDO: [01]* \(0x[0-9a-f]+\), [0-9]+ bits$/ {
    print $2, ($4 ~ /^\(/ ? "" : $4) > tdo; next
  }
  { printf "unparsed sigrok line %d: %s\n", NR, $0; bad = 1 }
  END { exit bad }' "$decoded" || fail "sigrok-cli output not understood ($decoded)"
touch "$out/decoded_states.txt" "$out/decoded_tdo.txt"

# The decoder assumes Run-Test/Idle at its start and ignores TRST: of the five
# TMS = 1 clocks under trst_n at power-up it reads the first two as
# Select-DR-Scan and Select-IR-Scan and is in Test-Logic-Reset from the third.
# It reports the state after every rising edge but the last.
awk -v model="$model_states" '
  BEGIN {
    while ((getline line < model) > 0) expected[++model_count] = line
    start[1] = "SELECT-DR-SCAN"; start[2] = "SELECT-IR-SCAN"
  }
  {
    edge = NR
    want = edge <= 2 ? start[edge] : expected[edge]
    if ($0 != want && errors++ < 10)
      printf "state after tck rising edge %d: decoder %s, model %s\n", edge, $0, want
  }
  END {
    if (NR != model_count - 1) {
      printf "decoder reported %d states, model has %d edges (expected %d)\n", NR, model_count,
        model_count - 1
      errors++
    }
    if (model_count < 6 || expected[3] != "TEST-LOGIC-RESET") {
      print "model sequence does not start with the power-up TMS = 1 clocks"
      errors++
    }
    printf "sigrok states: %d compared with the model\n", NR
    exit errors > 0
  }' "$out/decoded_states.txt" || fail "decoded TAP states differ from the model"

# Scan-out at each Update-xR: kind always, bits where the sequence gives the
# spec's value ("*" marks a scan with no expected value).
awk -v model="$model_tdo" '
  BEGIN { while ((getline line < model) > 0) expected[++model_count] = line }
  {
    split(expected[NR], want, " ")
    if ($1 != want[1] || (want[2] != "*" && $2 != want[2])) {
      if (errors++ < 10) printf "scan %d: decoder %s %s, expected %s\n", NR, $1, $2, expected[NR]
    } else if (want[2] != "*") {
      checked++
    }
  }
  END {
    if (NR != model_count) {
      printf "decoder reported %d scans, model %d\n", NR, model_count
      errors++
    }
    if (checked == 0) {
      print "no scan with an expected value was compared"
      errors++
    }
    printf "sigrok scans: %d, %d with spec values matched\n", NR, checked
    exit errors > 0
  }' "$out/decoded_tdo.txt" || fail "decoded scan-out differs from the spec values"

echo "PASS top-sigrok (seed $seed)"
