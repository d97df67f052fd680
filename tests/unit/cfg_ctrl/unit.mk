# Two parameter sets: the default (16 pins, one bank) and 20 pins (two banks,
# the second partly present) with nonzero reset safe values.
CFG_CTRL_SRCS := rtl/vox_cfg_front.v rtl/checkers/vox_cfg_front_chk.sv \
	rtl/vox_scan_cfg_ctrl.v rtl/checkers/vox_scan_cfg_ctrl_chk.sv \
	tests/unit/cfg_ctrl/tb_cfg_ctrl.sv

UNITS += cfg_ctrl
cfg_ctrl_SRCS := $(CFG_CTRL_SRCS)
cfg_ctrl_TOP := tb_cfg_ctrl
cfg_ctrl_SEEDS := 1 2 3 20261218

UNITS += cfg_ctrl_n20
cfg_ctrl_n20_SRCS := $(CFG_CTRL_SRCS) tests/unit/cfg_ctrl/tb_cfg_ctrl_n20.sv
cfg_ctrl_n20_TOP := tb_cfg_ctrl_n20
cfg_ctrl_n20_SEEDS := 1 2 3 20261218
