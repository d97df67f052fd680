# The common config front end vox_cfg_front inside a testbench block with its
# own field table, sets, lock, busy command and random word_hold, at both
# values of COMMIT_ACK, with its bound checker.
VOX_CFG_FRONT_SRCS := rtl/vox_cfg_front.v rtl/checkers/vox_cfg_front_chk.sv \
	tests/unit/vox_cfg_front/tb_vox_cfg_front.sv

UNITS += vox_cfg_front vox_cfg_front_ack
vox_cfg_front_SRCS := $(VOX_CFG_FRONT_SRCS)
vox_cfg_front_TOP := tb_vox_cfg_front
vox_cfg_front_SEEDS := 1 2 3 20261218
vox_cfg_front_ack_SRCS := $(VOX_CFG_FRONT_SRCS)
vox_cfg_front_ack_TOP := tb_vox_cfg_front_ack
vox_cfg_front_ack_SEEDS := 1 2 3 20261218
