UNITS += stall_guard
stall_guard_SRCS := rtl/vox_sync_bit.v rtl/vox_scan_stall_guard.v \
	rtl/checkers/vox_scan_stall_guard_chk.sv tests/unit/stall_guard/tb_stall_guard.sv
stall_guard_TOP := tb_stall_guard
stall_guard_SEEDS := 1 2 3 20261218
