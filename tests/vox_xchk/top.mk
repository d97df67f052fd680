# vox_xchk top-level tests: the block with its bound checkers and the block
# reference model (tests/vox_xchk/model), Verilated once per parameter set;
# each top-xchk-<test> runs its scenario (+test=<test>) at every set on fixed
# named seeds. Sets: N_PINS 16 and 20 at SKEW 0, 3 and 7; the 20-pin sets
# have nonzero reset safe values and reset limits other than the defaults.
# The period set n16s3p has a nonzero RESET_SELFTEST_PERIOD (the sweep runs
# from rst_sys); it runs only the scenarios that allow a sweep beside them
# (XCHK_TOP_PERIOD_TESTS): the others time injections or outputs exactly.
XCHK_TOP_SETS := n16s0 n16s3 n16s7 n20s0 n20s3 n20s7
XCHK_TOP_PARAMS_n16s0 := -GN_PINS=16 -GSKEW=0
XCHK_TOP_PARAMS_n16s3 := -GN_PINS=16 -GSKEW=3
XCHK_TOP_PARAMS_n16s7 := -GN_PINS=16 -GSKEW=7
XCHK_TOP_PARAMS_n20s0 := -GN_PINS=20 -GSKEW=0 -GRESET_SAFE_O="20'hA5C3E" \
	-GRESET_SAFE_OE="20'h5F00F" -GRESET_MISMATCH_WEIGHT=3 -GRESET_FAULT_LIMIT=40
XCHK_TOP_PARAMS_n20s3 := -GN_PINS=20 -GSKEW=3 -GRESET_SAFE_O="20'h0F5A3" \
	-GRESET_SAFE_OE="20'hC3F0F" -GRESET_MISMATCH_WEIGHT=3 -GRESET_FAULT_LIMIT=40
XCHK_TOP_PARAMS_n20s7 := -GN_PINS=20 -GSKEW=7 -GRESET_SAFE_O="20'h3C0F1" \
	-GRESET_SAFE_OE="20'hFFFF0" -GRESET_MISMATCH_WEIGHT=3 -GRESET_FAULT_LIMIT=40
XCHK_TOP_PERIOD_SETS := n16s3p
XCHK_TOP_PARAMS_n16s3p := -GN_PINS=16 -GSKEW=3 -GRESET_SELFTEST_PERIOD=40
XCHK_TOP_TESTS := random latch leak selftest commit badcfg reset backpressure sweep
XCHK_TOP_PERIOD_TESTS := random badcfg reset sweep
xchk_top_sets = $(XCHK_TOP_SETS) $(if $(filter $(1),$(XCHK_TOP_PERIOD_TESTS)),$(XCHK_TOP_PERIOD_SETS))
XCHK_TOP_SEEDS := 1 2 20261218
# Per-run time limit in seconds (a wall-clock limit is no pass; the
# testbench's own cycle watchdog stops a hung run first).
XCHK_TOP_TIMEOUT := 300

XCHK_TOP_SRCS := $(filter-out +incdir+%,$(shell cat rtl/vox_xchk.f)) \
	$(shell cat rtl/vox_xchk_checkers.f) \
	tests/vox_xchk/model/xchk_cfg_model.sv tests/vox_xchk/model/xchk_model.sv \
	tests/vox_xchk/top/tb_xchk_top.sv

define XCHK_TOP_SET_RULES
$(BUILD)/xchk_top/$(1)/Vtb_xchk_top: $(XCHK_TOP_SRCS) rtl/vox_xchk_defs.vh rtl/vox_defs.vh
	@mkdir -p $$(@D)
	verilator $(VSIM_FLAGS) --top-module tb_xchk_top $(XCHK_TOP_PARAMS_$(1)) -Mdir $$(@D) \
		$(XCHK_TOP_SRCS) > $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
endef
$(foreach s,$(XCHK_TOP_SETS) $(XCHK_TOP_PERIOD_SETS),$(eval $(call XCHK_TOP_SET_RULES,$(s))))

XCHK_TOP_BINS := $(foreach s,$(XCHK_TOP_SETS) $(XCHK_TOP_PERIOD_SETS),$(BUILD)/xchk_top/$(s)/Vtb_xchk_top)

define XCHK_TOP_TEST_RULES
VOX_XCHK_TOP_TESTS += top-xchk-$(1)
.PHONY: top-xchk-$(1)
top-xchk-$(1): $(XCHK_TOP_BINS)
	@status=0; for set in $(call xchk_top_sets,$(1)); do \
		tests/run_seeds.sh $(BUILD)/xchk_top/$$$$set/Vtb_xchk_top \
			$(BUILD)/xchk_top/$$$$set/logs/$(1) $(XCHK_TOP_TIMEOUT) $(XCHK_TOP_SEEDS) \
			-- +test=$(1) || status=1; \
	done; exit $$$$status
endef
$(foreach t,$(XCHK_TOP_TESTS),$(eval $(call XCHK_TOP_TEST_RULES,$(t))))
