# vox_fmon top-level tests: the block with its bound checkers and the
# SystemVerilog harness tests/vox_fmon/top/tb_fmon_top.sv, Verilated once;
# each top-fmon-<scenario> runs one scenario (+test=) on its fixed seeds.
FMON_TOP_SRCS := $(filter-out +incdir+%,$(shell cat rtl/vox_fmon.f)) \
	$(shell cat rtl/vox_fmon_checkers.f) tests/vox_fmon/top/tb_fmon_top.sv
FMON_TOP_BIN := $(BUILD)/fmon_top/Vtb_fmon_top
FMON_TOP_SEEDS := 1 2 3 20261218
FMON_TOP_TIMEOUT := 300
FMON_TOP_SCENARIOS := range fault stop commit selftest reset backpressure config fifo_reset periodic \
	resync_order commit_ack

$(FMON_TOP_BIN): $(FMON_TOP_SRCS) rtl/vox_fmon_defs.vh rtl/vox_defs.vh
	@mkdir -p $(@D)
	verilator $(VSIM_FLAGS) --sched-zero-delay --timescale 1ps/1ps --top-module tb_fmon_top -Mdir $(@D) \
		$(FMON_TOP_SRCS) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

define FMON_TOP_RULES
.PHONY: top-fmon-$(1)
top-fmon-$(1): $(FMON_TOP_BIN)
	tests/run_seeds.sh $$< $(BUILD)/fmon_top/logs_$(1) $(FMON_TOP_TIMEOUT) $(FMON_TOP_SEEDS) -- +test=$(1)
endef
$(foreach t,$(FMON_TOP_SCENARIOS),$(eval $(call FMON_TOP_RULES,$(t))))
VOX_FMON_TOP_TESTS += $(addprefix top-fmon-,$(FMON_TOP_SCENARIOS))
