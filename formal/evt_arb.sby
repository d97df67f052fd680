# vox_evt_arb at N_IN 3 (vox_scan's and vox_xchk's width): one step per
# clk_sys edge; the inputs and the sink free (the sources may even break
# their own stream rules). Paths are relative to the repository root; the
# counts (7 + one priority assertion per input) guard against a property
# left out.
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
read_slang vox_evt_arb.v evt_arb_props.sv --top vox_evt_arb -G N_IN=3
prep -top vox_evt_arb
select -assert-count 10 t:$check r:FLAVOR=assert %i
select -assert-count 1 t:$check r:FLAVOR=cover %i

[files]
rtl/vox_evt_arb.v
formal/evt_arb_props.sv
