# vox_spi2jtag top-level tests: the block with its bound checkers, a vox_scan
# (STALL_CYCLES 200, set in the testbench) with its checkers behind it, and
# the SPI host and frame model of tests/vox_spi2jtag/top/; Verilated once;
# each top-spi2jtag-<test> runs its scenario (+test=<test>) on fixed seeds:
# crc (the host model's CRC8H2F), link (every operation, modes 0 and 3, SCLK
# clk_sys/16 to /64 and slower), scan (IDCODE, SAMPLE/PRELOAD, EXTEST on
# vox_scan), errors (each frame error at random points, nothing else moved),
# ack (acknowledged reads with line faults both ways), reset (rst_sys in
# mid-frame and mid-shift), stall (a stalled host trips the guard under
# EXTEST), throughput (FIGURE lines: no TCK stop without capture at
# SCLK = clk_sys/16, TCK = clk_sys/32, nor with capture at TCK_HALF 18),
# timeout_edge (the opcode byte's 8th SCLK rise stepped one clk_sys cycle at
# a time across the time-out edge, FRAME_TIMEOUT 4, modes 0 and 3: each LINK
# record's opcode field against its own bits), end_edge (cs_n's rise stepped
# across the 8th rise, a tCSH violation: LENGTH or BAD_OP by the judgement
# order, then good frames taken).
S2J_TOP_TESTS := crc link scan errors ack reset stall throughput timeout_edge end_edge
S2J_TOP_SEEDS := 1 2 20261218
# Per-run time limit in seconds (a wall-clock limit is no pass; the
# testbench's own cycle watchdog stops a hung run first).
S2J_TOP_TIMEOUT := 300

S2J_TOP_SRCS := $(sort $(filter-out +incdir+%,$(shell cat rtl/vox_spi2jtag.f rtl/vox_scan.f)) \
	$(shell cat rtl/vox_spi2jtag_checkers.f rtl/vox_scan_checkers.f)) \
	tests/vox_spi2jtag/top/tb_spi2jtag_top.sv

$(BUILD)/spi2jtag_top/Vtb_spi2jtag_top: $(S2J_TOP_SRCS) rtl/vox_spi2jtag_defs.vh \
		rtl/vox_jtag_master_defs.vh rtl/vox_scan_defs.vh rtl/vox_defs.vh
	@mkdir -p $(@D)
	verilator $(VSIM_FLAGS) --top-module tb_spi2jtag_top -Mdir $(@D) \
		$(S2J_TOP_SRCS) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

define S2J_TOP_TEST_RULES
VOX_SPI2JTAG_TOP_TESTS += top-spi2jtag-$(1)
.PHONY: top-spi2jtag-$(1)
top-spi2jtag-$(1): $(BUILD)/spi2jtag_top/Vtb_spi2jtag_top
	tests/run_seeds.sh $$< $(BUILD)/spi2jtag_top/logs/$(1) $(S2J_TOP_TIMEOUT) $(S2J_TOP_SEEDS) \
		-- +test=$(1)
endef
$(foreach t,$(S2J_TOP_TESTS),$(eval $(call S2J_TOP_TEST_RULES,$(t))))
