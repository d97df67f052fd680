# vox_scan_cfg_ctrl: one step per clk_sys edge; s_cfg, m_rec_ready, cfg_lock
# and the guard's STATUS inputs free. The default 16 pins and 20 pins (two
# banks, nonzero reset set). abc pdr for the proofs: the common front end's
# input register can hold a waiting word (never in this unit, which holds
# none), a state that k-induction of any depth cannot rule out. Paths are
# relative to the repository root; the counts guard against a property left
# out.
[tasks]
n16 proof
n20 proof
n16_cover reach

[options]
proof: mode prove
reach: mode cover
reach: depth 12

[engines]
proof: abc pdr
reach: smtbmc yices

[script]
n16: read_slang vox_cfg_front.v vox_scan_cfg_ctrl.v cfg_ctrl_props.sv --top vox_scan_cfg_ctrl
n16_cover: read_slang vox_cfg_front.v vox_scan_cfg_ctrl.v cfg_ctrl_props.sv --top vox_scan_cfg_ctrl
n20: read_slang vox_cfg_front.v vox_scan_cfg_ctrl.v cfg_ctrl_props.sv --top vox_scan_cfg_ctrl -G N_BIDIR=20 -G RESET_SAFE_O=20'hA5A5A -G RESET_SAFE_OE=20'h0F0F0
prep -top vox_scan_cfg_ctrl
select -assert-count 4 t:$check r:FLAVOR=assert %i
select -assert-count 2 t:$check r:FLAVOR=cover %i

[files]
rtl/vox_cfg_front.v
rtl/vox_scan_cfg_ctrl.v
rtl/vox_scan_defs.vh
rtl/vox_defs.vh
formal/cfg_ctrl_props.sv
