# vox_scan_tap_ctrl: one model step per tck rising edge, trst_n free between
# edges (asynchronous reset as async2sync models it). Paths are relative to
# the repository root; the count guards against a property left out.
[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang vox_scan_tap_ctrl.v tap_ctrl_props.sv --top vox_scan_tap_ctrl
prep -top vox_scan_tap_ctrl
select -assert-count 8 t:$check r:FLAVOR=assert %i

[files]
rtl/vox_scan_tap_ctrl.v
rtl/vox_scan_defs.vh
rtl/vox_defs.vh
formal/tap_ctrl_props.sv
