# vox_xchk per-pin comparator XORs (combinational), every input combination.
UNITS += xchk_pin_compare
VOX_XCHK_UNITS += xchk_pin_compare
xchk_pin_compare_SRCS := rtl/vox_xchk_pin_compare.v \
	tests/vox_xchk/unit/pin_compare/tb_xchk_pin_compare.sv
xchk_pin_compare_TOP := tb_xchk_pin_compare
xchk_pin_compare_SEEDS := 1 2 20261218
