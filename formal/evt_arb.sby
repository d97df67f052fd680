# vox_scan_evt_arb: one step per clk_sys edge; the three sources and the sink
# free (the sources may even break their own stream rules). Paths are
# relative to the repository root; the counts guard against a property left
# out.
[tasks]
prove proof
cover reach

[options]
proof: mode prove
reach: mode cover
reach: depth 8

[engines]
proof: abc pdr
reach: smtbmc

[script]
read_slang vox_scan_evt_arb.v evt_arb_props.sv --top vox_scan_evt_arb
prep -top vox_scan_evt_arb
select -assert-count 9 t:$check r:FLAVOR=assert %i
select -assert-count 1 t:$check r:FLAVOR=cover %i

[files]
rtl/vox_scan_evt_arb.v
formal/evt_arb_props.sv
