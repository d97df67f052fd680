# vox_fmon_verdict at a short window (WINDOW 16, RESP_TIMEOUT 8, limits 10
# and 20, SELFTEST_PERIOD 2), every port free but the settings' WINDOW
# (held at 16 for the timeout bound): prove, from rst_ref at power-up, the
# fault, judging and timeout properties of fmon_verdict_props.sv; upset,
# from any initial state with no reset required, that an illegal state code
# sets fault; cover: a cleared fault, a self-test and a LOSS are reachable.
[tasks]
prove proof reset
upset proof free
cover reach reset

[options]
proof: mode prove
reach: mode cover
reach: depth 60

[engines]
proof: abc pdr
reach: smtbmc

[script]
read_slang vox_fmon_limit_compare.v vox_fmon_verdict.v fmon_verdict_props.sv verdict_bind.sv --top vox_fmon_verdict -G WINDOW=16 -G LOW_LIMIT=10 -G HIGH_LIMIT=20 -G RESP_TIMEOUT=8 -G SYS_PER_REF=1 -G SELFTEST_PERIOD=2
prep -top vox_fmon_verdict
reset: select -assert-count 4 t:$check r:FLAVOR=assert %i
free: select -assert-count 1 t:$check r:FLAVOR=assert %i
reset: select -assert-count 3 t:$check r:FLAVOR=cover %i

[file verdict_bind.sv]
reset: bind vox_fmon_verdict fmon_verdict_props #(.WINDOW(WINDOW), .RESP_TIMEOUT(RESP_TIMEOUT), .FREE_START(1'b0)) u_props (.*);
free: bind vox_fmon_verdict fmon_verdict_props #(.WINDOW(WINDOW), .RESP_TIMEOUT(RESP_TIMEOUT), .FREE_START(1'b1)) u_props (.*);

[files]
rtl/vox_fmon_limit_compare.v
rtl/vox_fmon_verdict.v
rtl/vox_fmon_defs.vh
rtl/vox_defs.vh
formal/fmon_verdict_props.sv
