# vox_jtag_master with its bound checker, vox_scan with its checkers as the
# target, and the shared testbench in tests/vox_jtag_master/unit/common/.
JTAG_MASTER_TB_SRCS := $(sort $(filter-out +incdir+%,$(shell cat rtl/vox_jtag_master.f rtl/vox_scan.f)) \
	$(shell cat rtl/vox_jtag_master_checkers.f rtl/vox_scan_checkers.f)) \
	tests/vox_jtag_master/unit/common/tb_jtag_master.sv
# Scenarios: the latency table and the restarts after a stop, no dead TCK
# period back to back and one period per shifted bit (FIGURE lines) at HALF
# 4, 5, random and 300; the round-trip rule at its limit and one cycle
# beyond it, read through vox_scan's IDCODE, IR capture and BYPASS.
UNITS += jtag_master_timing
VOX_JTAG_MASTER_UNITS += jtag_master_timing
jtag_master_timing_SRCS := $(JTAG_MASTER_TB_SRCS)
jtag_master_timing_TOP := tb_jtag_master
jtag_master_timing_SEEDS := 1 2 3 20261218
jtag_master_timing_ARGS := +test=timing,tdo
