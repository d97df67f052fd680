# make coverage: line and branch coverage of vox_scan's RTL (rtl/*.v of
# rtl/vox_scan.f) and the test plan's cover points (rtl/checkers/
# vox_scan_cover.sv), from Verilator's own counters over the unit and
# top-level tests, in a build of its own under $(BUILD)/coverage; the test
# builds keep their flags. tests/coverage_report.py merges the runs, applies
# tests/coverage_exclusions.txt and fails below target.
COV_BUILD := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_COVER_FILE := rtl/checkers/vox_scan_cover.sv
COV_EXCLUSIONS := tests/coverage_exclusions.txt
COV_SCRIPT := tests/coverage_report.py
# Per-run time limit in seconds (the testbenches' cycle watchdogs come first).
COV_TIMEOUT := 600

# ---------------------------------------------------------------- unit tests
# Every vox_scan unit test, built as make test builds it plus the coverage
# counters and the cover modules, on all of its seeds (each run is short).
COV_VSIM_FLAGS := $(subst -j 0,-j 2,$(VSIM_FLAGS)) $(COV_FLAGS)

# A run always leaves <run>.status (PASS or FAIL) and, if it got that far,
# <run>.dat; the report fails on any FAIL and merges only passing runs.
# $(1) run name, $(2) binary, $(3) seed, $(4) extra arguments.
define COV_RUN_RULE
COV_RUNS += $(1)
$(COV_BUILD)/runs/$(1).status: $(2)
	@mkdir -p $$(@D)
	@rm -f $(COV_BUILD)/runs/$(1).dat
	@if tests/run_seeds.sh $(2) $(COV_BUILD)/logs/$(1) $(COV_TIMEOUT) $(3) -- \
		+verilator+coverage+file+$(COV_BUILD)/runs/$(1).dat $(4) > $(COV_BUILD)/runs/$(1).log 2>&1; \
	then echo PASS > $$@; else echo FAIL > $$@; fi; \
	echo "$$$$(cat $$@) $(1)"
endef

define COV_UNIT_RULES
$(COV_BUILD)/unit/$(1)/V$$($(1)_TOP): $$($(1)_SRCS) $(DEFS) $(COV_COVER_FILE)
	@mkdir -p $$(@D)
	verilator $(COV_VSIM_FLAGS) --top-module $$($(1)_TOP) -Mdir $$(@D) \
		$$($(1)_SRCS) $(COV_COVER_FILE) > $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
$$(foreach s,$$($(1)_SEEDS),$$(eval $$(call COV_RUN_RULE,unit-$(1)-$$(s),$(COV_BUILD)/unit/$(1)/V$$($(1)_TOP),$$(s),$$($(1)_ARGS))))
endef

COV_RUNS :=
$(foreach u,$(SCAN_UNITS),$(eval $(call COV_UNIT_RULES,$(u))))

# ---------------------------------------------------------------- top level
# The top level at the default parameter set, Verilated as tests/top/top.mk
# does it plus the coverage counters; each test links it with the harness and
# tests/top/cov_write.cpp, which writes the counters at exit.
COV_TOP_OBJ := $(COV_BUILD)/top/obj
COV_TOP_LIB := $(COV_TOP_OBJ)/libVvox_scan.a
COV_TOP_CXXFLAGS := $(subst $(TOP_OBJ_default),$(COV_TOP_OBJ),$(TOP_CXXFLAGS_default))

$(COV_TOP_LIB): $(RTL_FILES) $(CHK_FILES) $(DEFS) tests/top/top_public.vlt \
		$(call top_param_header,default)
	@mkdir -p $(@D)
	verilator --cc --build --assert -j 2 -Irtl --top-module vox_scan \
		--x-initial unique --x-assign unique -Wno-lint -Wno-style -CFLAGS -O2 $(COV_FLAGS) \
		-f $(call top_param_options,default) \
		-Mdir $(@D) tests/top/top_public.vlt $(RTL_FILES) $(CHK_FILES) \
		> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Top-level tests in the coverage build, with their make target's arguments.
# One seed each (the first of the target's seeds); the soak runs 500,000
# cycles instead of 2,000,000.
COV_TOP_NAMES := stall sample tap corner config events soak bsdl fasttck cov_guard_lost
COV_TOP_SEED := 1
COV_TOP_ARGS_config := $(TOP_MORE_CONFIG_ARGS)
COV_TOP_ARGS_events := $(TOP_MORE_EVENTS_ARGS)
COV_TOP_ARGS_soak := +watchdog=700000 +soak_cycles=500000
COV_TOP_ARGS_bsdl := +bsdl=doc/vox_scan.bsd +watchdog=2000000
COV_TOP_ARGS_fasttck := +watchdog=2500000
COV_TOP_ARGS_cov_guard_lost := +watchdog=300000
# Top-level targets not run here, each with its reason (printed by the
# report). Any other entry of TOP_TESTS that is not run here fails coverage;
# test_<name>.cpp is the test of target top-<name> with _ written as -.
COV_TOP_SKIPPED := top-openocd top-openocd-p2 top-sigrok \
	top-stall-p2 top-sample-p2 top-tap-p2 top-corner-p2 top-fasttck-p2 \
	top-config-p2 top-events-p2 top-soak-p2
COV_SKIP_REASON_JTAG := the JTAG server harness driven by OpenOCD or sigrok-cli is not built for coverage
COV_SKIP_REASON_P2 := second parameter set: the top level is built for coverage at the default set only
COV_TOP_MISSING := $(filter-out $(subst _,-,$(addprefix top-,$(COV_TOP_NAMES))) $(COV_TOP_SKIPPED),$(TOP_TESTS))

define COV_TOP_RULES
$(COV_BUILD)/top/test_$(1): tests/top/test_$(1).cpp tests/top/cov_write.cpp $(TOP_HARNESS_DEPS) \
		$(call top_param_header,default) $(COV_TOP_LIB)
	@mkdir -p $$(@D)
	$$(CXX) $(COV_TOP_CXXFLAGS) -DVM_COVERAGE=1 -o $$@ tests/top/test_$(1).cpp \
		tests/top/top_harness.cpp tests/top/cov_write.cpp \
		$(COV_TOP_LIB) $(COV_TOP_OBJ)/libverilated.a -pthread -latomic
$$(eval $$(call COV_RUN_RULE,top-$(1)-$(COV_TOP_SEED),$(COV_BUILD)/top/test_$(1),$(COV_TOP_SEED),$(COV_TOP_ARGS_$(1))))
endef
$(foreach t,$(COV_TOP_NAMES),$(eval $(call COV_TOP_RULES,$(t))))

# ---------------------------------------------------------------- report
.PHONY: coverage
coverage: $(addprefix $(COV_BUILD)/runs/,$(addsuffix .status,$(COV_RUNS)))
	@for t in $(filter top-openocd% top-sigrok%,$(COV_TOP_SKIPPED)); do \
		echo "SKIPPED $$t: $(COV_SKIP_REASON_JTAG)"; done
	@for t in $(filter %-p2,$(filter-out top-openocd%,$(COV_TOP_SKIPPED))); do \
		echo "SKIPPED $$t: $(COV_SKIP_REASON_P2)"; done
	@[ -z "$(strip $(COV_TOP_MISSING))" ] || \
		{ echo "FAIL coverage: top-level tests neither run nor skipped with a reason: $(COV_TOP_MISSING)"; exit 1; }
	python3 $(COV_SCRIPT) --runs $(COV_BUILD)/runs --out $(COV_BUILD) \
		--exclusions $(COV_EXCLUSIONS) --cover-file $(COV_COVER_FILE) \
		--rtl $(RTL_FILES) -- $(COV_RUNS)
