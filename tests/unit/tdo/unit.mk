UNITS += tdo
tdo_SRCS := tests/unit/common/tck_tb_pkg.sv rtl/vox_scan_tdo.v \
	rtl/checkers/vox_scan_tdo_chk.sv tests/unit/tdo/tb_tdo.sv
tdo_TOP := tb_tdo
tdo_SEEDS := 1 2 3 20261218
