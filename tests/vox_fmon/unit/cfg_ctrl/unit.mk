UNITS += fmon_cfg_ctrl
VOX_FMON_UNITS += fmon_cfg_ctrl
fmon_cfg_ctrl_SRCS := rtl/vox_sync_bit.v rtl/vox_cfg_front.v rtl/checkers/vox_cfg_front_chk.sv \
	rtl/vox_fmon_cfg_ctrl.v rtl/checkers/vox_fmon_cfg_ctrl_chk.sv \
	tests/vox_fmon/unit/cfg_ctrl/tb_fmon_cfg_ctrl.sv
fmon_cfg_ctrl_TOP := tb_fmon_cfg_ctrl
fmon_cfg_ctrl_SEEDS := 1 2 3 20261218
