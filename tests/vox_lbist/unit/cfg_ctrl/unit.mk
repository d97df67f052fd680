# vox_lbist config controller through a model of the field table, at 16 pins
# (parameter defaults) and 20 pins (8-bit IR, nonzero reset values) in one
# testbench.
UNITS += lbist_cfg_ctrl
VOX_LBIST_UNITS += lbist_cfg_ctrl
lbist_cfg_ctrl_SRCS := rtl/vox_cfg_front.v rtl/checkers/vox_cfg_front_chk.sv \
	rtl/vox_lbist_cfg_ctrl.v rtl/checkers/vox_lbist_cfg_ctrl_chk.sv \
	tests/vox_lbist/unit/cfg_ctrl/tb_lbist_cfg_ctrl.sv
lbist_cfg_ctrl_TOP := tb_lbist_cfg_ctrl
lbist_cfg_ctrl_SEEDS := 1 2 20261219
$(BUILD)/unit/lbist_cfg_ctrl/Vtb_lbist_cfg_ctrl: rtl/vox_lbist_defs.vh rtl/vox_jtag_master_defs.vh rtl/vox_defs.vh
