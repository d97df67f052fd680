# vox_jtag_master with its bound checker, vox_scan with its checkers as the
# target, and the shared testbench in tests/vox_jtag_master/unit/common/.
JTAG_MASTER_TB_SRCS := $(sort $(filter-out +incdir+%,$(shell cat rtl/vox_jtag_master.f rtl/vox_scan.f)) \
	$(shell cat rtl/vox_jtag_master_checkers.f rtl/vox_scan_checkers.f)) \
	tests/vox_jtag_master/unit/common/tb_jtag_master.sv
# Scenario: HALF raised while idle, the next period starting sooner than the
# new HALF after the last rise: the hold after a rise is that rise's HALF.
UNITS += jtag_master_half_change
VOX_JTAG_MASTER_UNITS += jtag_master_half_change
jtag_master_half_change_SRCS := $(JTAG_MASTER_TB_SRCS)
jtag_master_half_change_TOP := tb_jtag_master
jtag_master_half_change_SEEDS := 1 2
jtag_master_half_change_ARGS := +test=half_change
