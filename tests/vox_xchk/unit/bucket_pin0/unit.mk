# vox_xchk_bucket's MISMATCH record for a compare counted through
# mismatch_any alone while pin 0 is the checked pin. Built without the
# bucket's checker: its working-block rule (the two paths agree) forbids
# this input, which models a stuck path.
UNITS += xchk_bucket_pin0
VOX_XCHK_UNITS += xchk_bucket_pin0
xchk_bucket_pin0_SRCS := rtl/vox_xchk_bucket.v tests/vox_xchk/unit/bucket_pin0/tb_xchk_bucket_pin0.sv
xchk_bucket_pin0_TOP := tb_xchk_bucket_pin0
xchk_bucket_pin0_SEEDS := 1 2 20261218
$(BUILD)/unit/xchk_bucket_pin0/Vtb_xchk_bucket_pin0: rtl/vox_xchk_defs.vh rtl/vox_defs.vh
