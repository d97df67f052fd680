UNITS += tap_ctrl
tap_ctrl_SRCS := tests/unit/common/tck_tb_pkg.sv rtl/vox_scan_tap_ctrl.v \
	rtl/checkers/vox_scan_tap_ctrl_chk.sv tests/unit/tap_ctrl/tb_tap_ctrl.sv
tap_ctrl_TOP := tb_tap_ctrl
tap_ctrl_SEEDS := 1 2 3 20261218
