# vox_xchk discrepancy counter, fault latch and record slots, at 16 and 20
# pins in one testbench.
UNITS += xchk_bucket
VOX_XCHK_UNITS += xchk_bucket
xchk_bucket_SRCS := rtl/vox_xchk_bucket.v rtl/checkers/vox_xchk_bucket_chk.sv \
	rtl/checkers/vox_xchk_props_chk.sv \
	tests/vox_xchk/unit/bucket/tb_xchk_bucket.sv
xchk_bucket_TOP := tb_xchk_bucket
xchk_bucket_SEEDS := 1 2 20261218
$(BUILD)/unit/xchk_bucket/Vtb_xchk_bucket: rtl/vox_xchk_defs.vh rtl/vox_defs.vh
