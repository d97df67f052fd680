# vox_xchk record arbiter: fixed priority, registered output, order.
UNITS += xchk_evt_arb
VOX_XCHK_UNITS += xchk_evt_arb
xchk_evt_arb_SRCS := rtl/vox_evt_arb.v rtl/checkers/vox_evt_arb_chk.sv \
	tests/vox_xchk/unit/evt_arb/tb_xchk_evt_arb.sv
xchk_evt_arb_TOP := tb_xchk_evt_arb
xchk_evt_arb_SEEDS := 1 2 20261218
$(BUILD)/unit/xchk_evt_arb/Vtb_xchk_evt_arb: rtl/vox_xchk_defs.vh rtl/vox_defs.vh
