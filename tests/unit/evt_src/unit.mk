UNITS += evt_src
evt_src_SRCS := tests/unit/common/tck_tb_pkg.sv rtl/vox_scan_evt_src.v \
	rtl/checkers/vox_scan_evt_src_chk.sv tests/unit/evt_src/tb_evt_src.sv
evt_src_TOP := tb_evt_src
evt_src_SEEDS := 1 2 3 20261218
