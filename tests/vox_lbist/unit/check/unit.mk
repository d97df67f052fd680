# vox_lbist result checker fed with TDO word streams of the specification's
# program, against a model of the judge; defaults and 20 pins, 3 inputs,
# 8-bit IR, another IDCODE, no Capture-IR guard bit, in one testbench.
UNITS += lbist_check
VOX_LBIST_UNITS += lbist_check
lbist_check_SRCS := rtl/vox_lbist_check.v rtl/checkers/vox_lbist_check_chk.sv \
	tests/vox_lbist/unit/check/tb_lbist_check.sv
lbist_check_TOP := tb_lbist_check
lbist_check_SEEDS := 1 2 20261219
$(BUILD)/unit/lbist_check/Vtb_lbist_check: rtl/vox_lbist_defs.vh rtl/vox_jtag_master_defs.vh rtl/vox_defs.vh
