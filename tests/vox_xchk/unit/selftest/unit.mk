# vox_xchk comparator self-test injector and check, at 16, 20 and 256 pins
# in one testbench.
UNITS += xchk_selftest
VOX_XCHK_UNITS += xchk_selftest
xchk_selftest_SRCS := rtl/vox_xchk_selftest.v rtl/checkers/vox_xchk_selftest_chk.sv \
	rtl/checkers/vox_xchk_props_chk.sv \
	tests/vox_xchk/unit/selftest/tb_xchk_selftest.sv
xchk_selftest_TOP := tb_xchk_selftest
xchk_selftest_SEEDS := 1 2 20261218
$(BUILD)/unit/xchk_selftest/Vtb_xchk_selftest: rtl/vox_xchk_defs.vh rtl/vox_defs.vh
