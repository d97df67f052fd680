# vox_lbist record unit against the specification's START, PIN_FAIL and
# SUMMARY layouts and order, under m_rec back-pressure and rst_sys at random
# points; 16, 3 and 256 pins in one testbench.
UNITS += lbist_rec
VOX_LBIST_UNITS += lbist_rec
lbist_rec_SRCS := rtl/vox_lbist_rec.v rtl/checkers/vox_lbist_rec_chk.sv \
	tests/vox_lbist/unit/rec/tb_lbist_rec.sv
lbist_rec_TOP := tb_lbist_rec
lbist_rec_SEEDS := 1 2 20261219
$(BUILD)/unit/lbist_rec/Vtb_lbist_rec: rtl/vox_lbist_defs.vh rtl/vox_jtag_master_defs.vh rtl/vox_defs.vh
