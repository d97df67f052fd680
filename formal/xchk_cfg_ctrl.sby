# vox_xchk_cfg_ctrl (with the common vox_cfg_front) with s_cfg, the fault,
# force_safe, the busy flag, the counts and the sink free, at the default
# parameters and at 20 pins with nonzero reset values and a reset period.
# k-induction at depth 3 (a complete proof; the shadow lemma makes the
# active set's rule inductive). Paths are relative to the repository root;
# the count guards against a property left out.
[tasks]
n16
n20

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
n16: read_slang vox_cfg_front.v vox_xchk_cfg_ctrl.v xchk_cfg_ctrl_props.sv --top vox_xchk_cfg_ctrl
n20: read_slang vox_cfg_front.v vox_xchk_cfg_ctrl.v xchk_cfg_ctrl_props.sv --top vox_xchk_cfg_ctrl -G N_PINS=20 -G RESET_SAFE_O=20'hA5C3E -G RESET_SAFE_OE=20'h5F00F -G RESET_MISMATCH_WEIGHT=3 -G RESET_FAULT_LIMIT=40 -G RESET_SELFTEST_PERIOD=100
prep -top vox_xchk_cfg_ctrl
select -assert-count 6 t:$check r:FLAVOR=assert %i

[files]
rtl/vox_cfg_front.v
rtl/vox_xchk_cfg_ctrl.v
rtl/vox_xchk_defs.vh
rtl/vox_defs.vh
formal/xchk_cfg_ctrl_props.sv
