# vox_xchk comparator and safe-biased output stage, at 16 pins (reset safe all
# zeros) and 20 pins (nonzero reset safe values) in one testbench.
UNITS += xchk_compare
VOX_XCHK_UNITS += xchk_compare
xchk_compare_SRCS := $(wildcard rtl/vox_xchk_pin_compare.v) rtl/vox_xchk_compare.v \
	rtl/checkers/vox_xchk_compare_chk.sv rtl/checkers/vox_xchk_props_chk.sv \
	tests/vox_xchk/unit/compare/tb_xchk_compare.sv
xchk_compare_TOP := tb_xchk_compare
xchk_compare_SEEDS := 1 2 20261218
$(BUILD)/unit/xchk_compare/Vtb_xchk_compare: rtl/vox_xchk_defs.vh rtl/vox_defs.vh
