# vox_jtag_master with its bound checker, vox_scan with its checkers as the
# target, and the shared testbench in tests/vox_jtag_master/unit/common/.
JTAG_MASTER_TB_SRCS := $(sort $(filter-out +incdir+%,$(shell cat rtl/vox_jtag_master.f rtl/vox_scan.f)) \
	$(shell cat rtl/vox_jtag_master_checkers.f rtl/vox_scan_checkers.f)) \
	tests/vox_jtag_master/unit/common/tb_jtag_master.sv
# Scenarios: random command streams with source gaps and TDO back-pressure,
# bad words and err_clear, rst_sys in operation (mostly in a SHIFT).
UNITS += jtag_master_stream
VOX_JTAG_MASTER_UNITS += jtag_master_stream
jtag_master_stream_SRCS := $(JTAG_MASTER_TB_SRCS)
jtag_master_stream_TOP := tb_jtag_master
jtag_master_stream_SEEDS := 1 2 3 20261218
jtag_master_stream_ARGS := +test=stream,errors,reset
