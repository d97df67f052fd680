UNITS += bsr bsr_small
bsr_SRCS := tests/unit/common/tck_tb_pkg.sv rtl/vox_scan_bsr.v \
	rtl/checkers/vox_scan_bsr_chk.sv tests/unit/bsr/tb_bsr.sv
bsr_TOP := tb_bsr
bsr_SEEDS := 1 2 3 20261218
# The same testbench at N_BIDIR = 3, N_IN = 0 and N_BIDIR = 1, N_IN = 1.
bsr_small_SRCS := $(bsr_SRCS)
bsr_small_TOP := tb_bsr_small
bsr_small_SEEDS := 1 2 3 20261218
