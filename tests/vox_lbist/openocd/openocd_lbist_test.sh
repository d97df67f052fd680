#!/usr/bin/env bash
# OpenOCD finds the target after vox_lbist's power-on self-test (the harness
# checks done, pass and the hand-back first): over remote_bitbang on a Unix
# socket to the external TAP pins, exactly one TAP, IR length and IDCODE.
# Arguments: harness binary, OpenOCD config, output folder, seed, expected
# IDCODE (hex), expected IR length.
set -u
name=top-lbist-openocd
if [ $# -ne 6 ]; then
  echo "FAIL $name: expected 6 arguments (binary config folder seed idcode ir_len), got $#"
  exit 1
fi
bin=$1 cfg=$2 out=$3 seed=$4 idcode_arg=$5 ir_len_expected=$6
server_limit_s=90
socket_wait_s=30
openocd_limit_s=45
max_commands=2000000
idcode=${idcode_arg#0x}
idcode=${idcode,,}
server_pid=

fail() {
  echo "FAIL $name (seed $seed): $*"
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
rm -f "$socket" "$server_log" "$openocd_log"

timeout "$server_limit_s" "$bin" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  --socket "$socket" --max-seconds "$openocd_limit_s" --max-commands "$max_commands" \
  >"$server_log" 2>&1 &
server_pid=$!
# The self-test runs first; the socket opens only once it has passed.
for _ in $(seq $((socket_wait_s * 10))); do
  [ -S "$socket" ] && break
  kill -0 "$server_pid" 2>/dev/null || break
  sleep 0.1
done
if [ ! -S "$socket" ]; then
  grep -E '^FAIL' "$server_log" | head -n 20
  tail -n 5 "$server_log"
  fail "harness did not open $socket (log: $server_log)"
fi

VOX_LBIST_JTAG_SOCKET=$socket timeout "$openocd_limit_s" openocd -f "$cfg" >"$openocd_log" 2>&1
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
  echo "FAIL $name (seed $seed): $*"
  errors=$((errors + 1))
}

[ $openocd_rc -eq 0 ] || check "openocd rc=$openocd_rc (log: $openocd_log)"
if [ $server_rc -ne 0 ] || ! grep -q '^PASS' "$server_log"; then
  grep '^FAIL' "$server_log" | head -n 20
  check "harness rc=$server_rc (log: $server_log)"
fi

found=$(grep -c 'tap/device found' "$openocd_log")
[ "$found" -eq 1 ] || check "OpenOCD found $found TAPs, expected 1"
grep -q "JTAG tap: vox_scan.tap tap/device found: 0x$idcode " "$openocd_log" ||
  check "OpenOCD did not find vox_scan.tap with IDCODE 0x$idcode"
if grep -E 'AUTO|UNEXPECTED|Unexpected|IR capture error|^Error' "$openocd_log"; then
  check "OpenOCD reported an extra TAP, a mismatch or an error"
fi

# scan_chain table: one row with the IDCODE read at init and the IR length.
rows=$(awk '$1 ~ /^[0-9]+$/ && $2 ~ /\./ && $4 ~ /^0x/' "$openocd_log")
[ "$(printf '%s\n' "$rows" | grep -c .)" -eq 1 ] || check "scan_chain lists not exactly one TAP: $rows"
read -r _ tap_name _ id_read _ ir_len _ <<<"$rows"
[ "${tap_name:-}" = vox_scan.tap ] || check "scan_chain TAP name '${tap_name:-}'"
[ "${id_read:-}" = "0x$idcode" ] || check "scan_chain IdCode '${id_read:-}', expected 0x$idcode"
[ "${ir_len:-}" = "$ir_len_expected" ] ||
  check "scan_chain IrLen '${ir_len:-}', expected $ir_len_expected"

# Register reads, values from the spec: IDCODE; BYPASS delays TDI by one bit
# and captures 0 (0xa5 -> 0x4a on 8 bits).
idcode_read=
expect_echo() {
  local key=$1 want=$2 got
  got=$(awk -v key="$key" '$1 == "vox_lbist" && $2 == key { print $3 }' "$openocd_log")
  if ! [[ "$got" =~ ^[0-9a-f]+$ ]] || [ $((16#$got)) -ne $((16#$want)) ]; then
    check "$key read '${got}', expected 0x$want"
  fi
  [ "$key" = idcode ] && idcode_read=$got
}
expect_echo idcode "$idcode"
expect_echo bypass 4a

grep -h -E '^lbist_jtag_server:|^FIGURE|tap/device found' "$server_log" "$openocd_log"
echo "FIGURE top_lbist_openocd_idcode value=0x${idcode_read:-none} target=0x$idcode" \
  "(OpenOCD after the self-test, TAPs found $found target=1, IR length ${ir_len:-none}" \
  "target=$ir_len_expected)"
[ $errors -eq 0 ] || exit 1
echo "PASS $name (seed $seed)"
