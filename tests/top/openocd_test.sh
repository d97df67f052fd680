#!/usr/bin/env bash
# Standard TAP behaviour seen by a real debugger: OpenOCD talks remote_bitbang
# to the harness over a Unix socket and must find exactly one TAP, with the
# IR length and IDCODE of the harness's parameter set, and read the registers
# by their opcodes.
# Arguments: harness binary, OpenOCD config, output folder, seed, expected
# IDCODE (hex), expected IR length.
set -u
if [ $# -ne 6 ]; then
  echo "FAIL top-openocd: expected 6 arguments (binary config folder seed idcode ir_len), got $#"
  exit 1
fi
bin=$1 cfg=$2 out=$3 seed=$4 idcode_arg=$5 ir_len_expected=$6
server_limit_s=60
openocd_limit_s=45
max_commands=2000000
idcode=${idcode_arg#0x}
idcode=${idcode,,}
server_pid=

fail() {
  echo "FAIL top-openocd: $*"
  if [ -n "$server_pid" ] && kill -0 "$server_pid" 2>/dev/null; then kill "$server_pid"; fi
  exit 1
}

[[ $idcode =~ ^[0-9a-f]{8}$ ]] || fail "IDCODE argument '$idcode_arg' is not 8 hex digits"
[[ $ir_len_expected =~ ^[0-9]+$ ]] || fail "IR length argument '$ir_len_expected' is not a number"
command -v openocd >/dev/null || fail "openocd not found on PATH"
[ -x "$bin" ] || fail "harness $bin not built"
[ -r "$cfg" ] || fail "config $cfg not readable"
mkdir -p "$out"
# A relative path keeps the socket name within the 108 bytes of sun_path.
socket=$out/jtag.sock
server_log=$out/server.log
openocd_log=$out/openocd.log
rm -f "$socket" "$server_log" "$openocd_log" "$out/tap_pins.vcd"

timeout "$server_limit_s" "$bin" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" \
  --socket "$socket" --vcd "$out/tap_pins.vcd" --max-seconds "$openocd_limit_s" \
  --max-commands "$max_commands" >"$server_log" 2>&1 &
server_pid=$!
for _ in $(seq 100); do
  [ -S "$socket" ] && break
  kill -0 "$server_pid" 2>/dev/null || break
  sleep 0.1
done
if [ ! -S "$socket" ]; then
  tail -n 20 "$server_log"
  fail "harness did not open $socket"
fi

VOX_SCAN_JTAG_SOCKET=$socket timeout "$openocd_limit_s" openocd -f "$cfg" >"$openocd_log" 2>&1
openocd_rc=$?
# The harness ends on OpenOCD's quit command or socket close.
for _ in $(seq 100); do
  kill -0 "$server_pid" 2>/dev/null || break
  sleep 0.1
done
kill -0 "$server_pid" 2>/dev/null && fail "harness still running after OpenOCD ended"
wait "$server_pid"
server_rc=$?
server_pid=

errors=0
check() {
  echo "FAIL top-openocd: $*"
  errors=$((errors + 1))
}

[ $openocd_rc -eq 0 ] || check "openocd rc=$openocd_rc (log: $openocd_log)"
if [ $server_rc -ne 0 ] || ! grep -q '^PASS' "$server_log"; then
  grep '^FAIL' "$server_log" | head -n 20
  check "harness rc=$server_rc (log: $server_log)"
fi

# OpenOCD reports every TAP it finds in the chain: exactly one, ours.
found=$(grep -c 'tap/device found' "$openocd_log")
[ "$found" -eq 1 ] || check "OpenOCD found $found TAPs, expected 1"
grep -q "JTAG tap: vox_scan.tap tap/device found: 0x$idcode " "$openocd_log" ||
  check "OpenOCD did not find vox_scan.tap with IDCODE 0x$idcode"
if grep -E 'AUTO|UNEXPECTED|Unexpected|IR capture error|^Error' "$openocd_log"; then
  check "OpenOCD reported an extra TAP, a mismatch or an error"
fi

# scan_chain table: one row, with the IDCODE read at init and the IR length
# (init has checked the Capture-IR pattern and the IR length against it).
rows=$(awk '$1 ~ /^[0-9]+$/ && $2 ~ /\./ && $4 ~ /^0x/' "$openocd_log")
[ "$(printf '%s\n' "$rows" | grep -c .)" -eq 1 ] || check "scan_chain lists not exactly one TAP: $rows"
read -r _ tap_name _ id_read _ ir_len _ <<<"$rows"
[ "${tap_name:-}" = vox_scan.tap ] || check "scan_chain TAP name '${tap_name:-}'"
[ "${id_read:-}" = "0x$idcode" ] || check "scan_chain IdCode '${id_read:-}', expected 0x$idcode"
[ "${ir_len:-}" = "$ir_len_expected" ] ||
  check "scan_chain IrLen '${ir_len:-}', expected $ir_len_expected"

# Register reads, values from the spec: IDCODE; BYPASS captures 0 and delays
# TDI by one bit (0xa5 -> 0x4a and 0x3c -> 0x78 on 8 bits, 0xf -> 0xe on 4).
expect_echo() {
  local name=$1 want=$2 got
  got=$(awk -v key="$name" '$1 == "vox_scan" && $2 == key { print $3 }' "$openocd_log")
  if ! [[ "$got" =~ ^[0-9a-f]+$ ]] || [ $((16#$got)) -ne $((16#$want)) ]; then
    check "$name read '${got}', expected 0x$want"
  fi
}
expect_echo idcode "$idcode"
expect_echo bypass 4a
expect_echo unknown_op e
expect_echo bypass_after_trst 78
expect_echo idcode_after_trst "$idcode"

grep -h -E '^jtag_server:|tap/device found' "$server_log" "$openocd_log"
[ $errors -eq 0 ] || exit 1
echo "PASS top-openocd (seed $seed)"
