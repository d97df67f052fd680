# vox_xchk skew delay line at every SKEW from 0 to 7 (one testbench, eight
# lines side by side, and a one-pin line at SKEW 7).
UNITS += xchk_skew_line
VOX_XCHK_UNITS += xchk_skew_line
xchk_skew_line_SRCS := rtl/vox_xchk_skew_line.v rtl/checkers/vox_xchk_skew_line_chk.sv \
	tests/vox_xchk/unit/skew_line/tb_xchk_skew_line.sv
xchk_skew_line_TOP := tb_xchk_skew_line
xchk_skew_line_SEEDS := 1 2 20261218
$(BUILD)/unit/xchk_skew_line/Vtb_xchk_skew_line: rtl/vox_xchk_defs.vh rtl/vox_defs.vh
