UNITS += fmon_counter
VOX_FMON_UNITS += fmon_counter
fmon_counter_SRCS := rtl/vox_sync_bit.v rtl/vox_fmon_counter.v rtl/checkers/vox_fmon_counter_chk.sv \
	tests/vox_fmon/unit/counter/tb_fmon_counter.sv
fmon_counter_TOP := tb_fmon_counter
fmon_counter_SEEDS := 1 2 3 20261218
