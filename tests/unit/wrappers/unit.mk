UNITS += wrappers
wrappers_SRCS := rtl/vox_sync_bit.v rtl/vox_reset_sync.v rtl/vox_regfile.v \
	tests/unit/wrappers/tb_wrappers.sv
wrappers_TOP := tb_wrappers
wrappers_SEEDS := 1 2 3 20261218
