# vox_xchk config controller through the config reference model, at 16 pins
# (parameter defaults) and 20 pins (nonzero reset values) in one testbench.
UNITS += xchk_cfg_ctrl
VOX_XCHK_UNITS += xchk_cfg_ctrl
xchk_cfg_ctrl_SRCS := tests/vox_xchk/model/xchk_cfg_model.sv rtl/vox_cfg_front.v \
	rtl/checkers/vox_cfg_front_chk.sv rtl/vox_xchk_cfg_ctrl.v \
	rtl/checkers/vox_xchk_cfg_ctrl_chk.sv rtl/checkers/vox_xchk_props_chk.sv \
	tests/vox_xchk/unit/cfg_ctrl/tb_xchk_cfg_ctrl.sv
xchk_cfg_ctrl_TOP := tb_xchk_cfg_ctrl
xchk_cfg_ctrl_SEEDS := 1 2 20261218
$(BUILD)/unit/xchk_cfg_ctrl/Vtb_xchk_cfg_ctrl: rtl/vox_xchk_defs.vh rtl/vox_defs.vh
