# vox_xchk with comparator XORs, flag flops and the counter's two input
# paths forced stuck from the testbench: the self-test (commanded, and the
# sweep) and the counter catch them, at 16 and 20 pins. Built without the
# bound checkers: they assert the working block's invariants (the stage-1
# flags equal the compare, the two paths agree), which each forced fault
# breaks on purpose; every other test runs them.
UNITS += xchk_stuck
VOX_XCHK_UNITS += xchk_stuck
xchk_stuck_SRCS := $(filter-out +incdir+%,$(shell cat rtl/vox_xchk.f)) \
	tests/vox_xchk/unit/stuck/tb_xchk_stuck.sv
xchk_stuck_TOP := tb_xchk_stuck
xchk_stuck_SEEDS := 1 2 20261218
$(BUILD)/unit/xchk_stuck/Vtb_xchk_stuck: rtl/vox_xchk_defs.vh rtl/vox_defs.vh
