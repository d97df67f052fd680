# vox_bundle_sync as vox_fmon uses it (STAGES 2): multiclock model with both
# clocks and both resets free inputs (any order, overlap and length of the
# resets, power-up included), every flop from any initial value; the data
# path at 2 bits (the handshake never looks at the data). prove: abc pdr on
# the safety properties of fmon_bundle_sync_props.sv with each reset held at
# least one edge of its clock (the common unit's rule); prove_rst4: at least
# 4 (vox_fmon's rule); cover: a delivered, a dropped and a word taken after a
# source reset are reachable.
[tasks]
prove proof rst1
prove_rst4 proof rst4
cover reach rst1

[options]
multiclock on
proof: mode prove
reach: mode cover
reach: depth 60

[engines]
proof: abc pdr
reach: smtbmc

[script]
read_slang vox_sync_bit.v vox_reset_sync.v vox_bundle_sync.v fmon_bundle_sync_props.sv bundle_bind.sv --top vox_bundle_sync -G WIDTH=2 -G STAGES=2
prep -top vox_bundle_sync
select -assert-count 5 t:$check r:FLAVOR=assert %i
select -assert-count 3 t:$check r:FLAVOR=cover %i

[file bundle_bind.sv]
rst1: bind vox_bundle_sync fmon_bundle_sync_props #(.WIDTH(WIDTH), .RST_MIN(1)) u_props (.*);
rst4: bind vox_bundle_sync fmon_bundle_sync_props #(.WIDTH(WIDTH), .RST_MIN(4)) u_props (.*);

[files]
rtl/vox_sync_bit.v
rtl/vox_reset_sync.v
rtl/vox_bundle_sync.v
formal/fmon_bundle_sync_props.sv
