UNITS += pad_mux
pad_mux_SRCS := rtl/vox_scan_pad_mux.v rtl/checkers/vox_scan_pad_mux_chk.sv \
	tests/unit/pad_mux/tb_pad_mux.sv
pad_mux_TOP := tb_pad_mux
pad_mux_SEEDS := 1 2 3 20261218
