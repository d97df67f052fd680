UNITS += dr_regs
dr_regs_SRCS := tests/unit/common/tck_tb_pkg.sv rtl/vox_scan_dr_regs.v \
	rtl/checkers/vox_scan_dr_regs_chk.sv tests/unit/dr_regs/tb_dr_regs.sv
dr_regs_TOP := tb_dr_regs
dr_regs_SEEDS := 1 2 3 20261218
