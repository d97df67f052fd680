# make coverage-<block>: line and branch coverage of a block's RTL (the rtl/*.v
# of rtl/<block>.f) from Verilator's own counters over the block's unit and
# top-level tests, and the test plan's cover points where the block has cover
# modules, in a build of its own under $(BUILD)/coverage (the test builds
# keep their flags). tests/coverage_report.py merges the runs, applies
# tests/coverage_exclusions_<block>.txt and fails below target.
# make coverage runs the blocks listed in COVERAGE_BLOCKS (released blocks).
COVERAGE_BLOCKS := vox_scan vox_fmon vox_xchk
COV_ALL_BLOCKS := vox_scan vox_fmon vox_xchk
COV_BUILD := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_VSIM_FLAGS := $(VSIM_FLAGS) $(COV_FLAGS)
COV_SCRIPT := tests/coverage_report.py
# Cover modules of the test plan, bound into every unit and top-level build
# of the block (a companion block's once it has the file).
COV_COVER_FILE_vox_scan := rtl/checkers/vox_scan_cover.sv
COV_COVER_FILE_vox_fmon := $(wildcard rtl/checkers/vox_fmon_cover.sv)
COV_COVER_FILE_vox_xchk := $(wildcard rtl/checkers/vox_xchk_cover.sv)
# Per-run time limit in seconds (the testbenches' cycle watchdogs come first).
COV_TIMEOUT := 600

# The companion blocks' unit and top-level lists are read after this file
# (mk/vox_*.mk), so the prerequisites below that name them are expanded a
# second time, once every makefile is read.
.SECONDEXPANSION:

# Runs, by name <folder>/<run> under $(COV_BUILD)/runs: unit/<unit>/<seed>
# (every seed but known failures), top/<test> (vox_scan, seed
# $(COV_TOP_SEED)), fmon_top/<scenario> and xchk_top/<set>/<test> (the first
# of the target's seeds). A run always leaves <run>.status (PASS or FAIL)
# and, if it got that far, <run>.dat; the report fails on any FAIL and merges
# only passing runs. $(1) binary, $(2) seed, $(3) extra arguments.
define COV_RUN
	@mkdir -p $(@D)
	@rm -f $(basename $@).dat
	@if tests/run_seeds.sh $(1) $(basename $@).logs $(COV_TIMEOUT) $(2) -- \
		+verilator+coverage+file+$(basename $@).dat $(3) > $(basename $@).log 2>&1; \
	then echo PASS > $@; else echo FAIL > $@; fi; echo "$$(cat $@) $(basename $@)"
endef
cov_seeds = $(filter-out %:xfail,$(1))
cov_unit_runs = $(foreach u,$(1),$(addprefix unit/$(u)/,$(call cov_seeds,$($(u)_SEEDS))))
COV_UNITS_vox_scan = $(SCAN_UNITS)
COV_UNITS_vox_fmon = $(VOX_FMON_UNITS)
COV_UNITS_vox_xchk = $(VOX_XCHK_UNITS)
cov_block_of = $(firstword $(foreach b,$(COV_ALL_BLOCKS),$(if $(filter $(1),$(COV_UNITS_$(b))),$(b))))
# Binaries made by the pattern rules below are kept between runs.
.PRECIOUS: $(COV_BUILD)/unit/%/Vcov $(COV_BUILD)/top/test_% $(COV_BUILD)/xchk_top/%/Vcov

# ---------------------------------------------------------------- unit tests
# Every unit test, built as make test builds it plus the coverage counters
# and its block's cover modules.
$(COV_BUILD)/unit/%/Vcov: $$($$*_SRCS) $(wildcard rtl/*.vh) $$(COV_COVER_FILE_$$(call cov_block_of,$$*))
	@mkdir -p $(@D)
	verilator $(COV_VSIM_FLAGS) --top-module $($*_TOP) -Mdir $(@D) -o Vcov \
		$($*_SRCS) $(COV_COVER_FILE_$(call cov_block_of,$*)) > $(@D)/build.log 2>&1 || \
		{ tail -n 40 $(@D)/build.log; exit 1; }
$(COV_BUILD)/runs/unit/%.status: $(COV_BUILD)/unit/$$(*D)/Vcov
	$(call COV_RUN,$<,$(*F),$($(*D)_ARGS))

# ---------------------------------------------------------------- vox_scan top level
# The top level at the default parameter set, Verilated as tests/top/top.mk
# does it plus the coverage counters; each test links it with the harness and
# tests/top/cov_write.cpp, which writes the counters at exit.
COV_TOP_OBJ := $(COV_BUILD)/top/obj
COV_TOP_LIB := $(COV_TOP_OBJ)/libVvox_scan.a
COV_TOP_CXXFLAGS := $(subst $(TOP_OBJ_default),$(COV_TOP_OBJ),$(TOP_CXXFLAGS_default))

$(COV_TOP_LIB): $(RTL_FILES) $(CHK_FILES) $(DEFS) tests/top/top_public.vlt \
		$(call top_param_header,default)
	@mkdir -p $(@D)
	verilator --cc --build --assert -j $(VSIM_JOBS) -Irtl --top-module vox_scan \
		--x-initial unique --x-assign unique -Wno-lint -Wno-style -CFLAGS -O2 $(COV_FLAGS) \
		-f $(call top_param_options,default) \
		-Mdir $(@D) tests/top/top_public.vlt $(RTL_FILES) $(CHK_FILES) \
		> $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Top-level tests in the coverage build, with their make target's arguments.
# One seed each; the soak runs 500,000 cycles instead of 2,000,000.
COV_TOP_NAMES := stall sample tap corner config events soak bsdl fasttck cov_guard_lost \
	events_reset
COV_TOP_SEED := 1
COV_TOP_ARGS_config := $(TOP_MORE_CONFIG_ARGS)
COV_TOP_ARGS_events := $(TOP_MORE_EVENTS_ARGS)
COV_TOP_ARGS_events_reset := $(TOP_MORE_EVENTS_ARGS)
COV_TOP_ARGS_soak := +watchdog=700000 +soak_cycles=500000
COV_TOP_ARGS_bsdl := +bsdl=doc/vox_scan.bsd +watchdog=2000000
COV_TOP_ARGS_fasttck := +watchdog=2500000
COV_TOP_ARGS_cov_guard_lost := +watchdog=300000

$(COV_BUILD)/top/test_%: tests/top/test_%.cpp tests/top/cov_write.cpp $(TOP_HARNESS_DEPS) \
		$(call top_param_header,default) $(COV_TOP_LIB)
	@mkdir -p $(@D)
	$(CXX) $(COV_TOP_CXXFLAGS) -DVM_COVERAGE=1 -o $@ tests/top/test_$*.cpp \
		tests/top/top_harness.cpp tests/top/cov_write.cpp \
		$(COV_TOP_LIB) $(COV_TOP_OBJ)/libverilated.a -pthread -latomic
$(COV_BUILD)/runs/top/%.status: $(COV_BUILD)/top/test_%
	$(call COV_RUN,$<,$(COV_TOP_SEED),$(COV_TOP_ARGS_$*))

COV_RUNS_vox_scan = $(call cov_unit_runs,$(SCAN_UNITS)) $(addprefix top/,$(COV_TOP_NAMES))
# Top-level targets not run here, each with its reason (printed by the
# report). Any other top-level target of a block that is not run here fails
# its coverage; test_<name>.cpp is the test of target top-<name> with _
# written as -.
COV_TOP_SKIPPED_vox_scan := top-openocd top-openocd-p2 top-sigrok \
	top-stall-p2 top-sample-p2 top-tap-p2 top-corner-p2 top-fasttck-p2 \
	top-config-p2 top-events-p2 top-soak-p2 top-events-reset-p2
cov_skip_reason = $(if $(filter %-p2,$(filter-out top-openocd%,$(1))),second parameter set: the \
	top level is built for coverage at the default set only,the JTAG server harness driven by \
	OpenOCD or sigrok-cli is not built for coverage)
COV_TOP_MISSING_vox_scan = $(filter-out $(subst _,-,$(addprefix top-,$(COV_TOP_NAMES))) \
	$(COV_TOP_SKIPPED_vox_scan),$(TOP_TESTS))

# ---------------------------------------------------------------- companion top levels
# Built as tests/vox_fmon/top.mk and tests/vox_xchk/top.mk build them (the
# same options), plus the coverage counters; every scenario at every set.
$(COV_BUILD)/fmon_top/Vcov: $$(FMON_TOP_SRCS) $(wildcard rtl/*.vh) $(COV_COVER_FILE_vox_fmon)
	@mkdir -p $(@D)
	verilator $(COV_VSIM_FLAGS) --sched-zero-delay --timescale 1ps/1ps --top-module tb_fmon_top \
		-Mdir $(@D) -o Vcov $(FMON_TOP_SRCS) $(COV_COVER_FILE_vox_fmon) > $(@D)/build.log 2>&1 || \
		{ tail -n 40 $(@D)/build.log; exit 1; }
$(COV_BUILD)/runs/fmon_top/%.status: $(COV_BUILD)/fmon_top/Vcov
	$(call COV_RUN,$<,$(firstword $(FMON_TOP_SEEDS)),+test=$*)
COV_RUNS_vox_fmon = $(call cov_unit_runs,$(VOX_FMON_UNITS)) $(addprefix fmon_top/,$(FMON_TOP_SCENARIOS))
COV_TOP_MISSING_vox_fmon = $(filter-out $(addprefix top-fmon-,$(FMON_TOP_SCENARIOS)),$(VOX_FMON_TOP_TESTS))

$(COV_BUILD)/xchk_top/%/Vcov: $$(XCHK_TOP_SRCS) $(wildcard rtl/*.vh)
	@mkdir -p $(@D)
	verilator $(COV_VSIM_FLAGS) --top-module tb_xchk_top $(XCHK_TOP_PARAMS_$*) \
		-Mdir $(@D) -o Vcov $(XCHK_TOP_SRCS) > $(@D)/build.log 2>&1 || \
		{ tail -n 40 $(@D)/build.log; exit 1; }
$(COV_BUILD)/runs/xchk_top/%.status: $(COV_BUILD)/xchk_top/$$(*D)/Vcov
	$(call COV_RUN,$<,$(firstword $(XCHK_TOP_SEEDS)),+test=$(*F))
COV_RUNS_vox_xchk = $(call cov_unit_runs,$(VOX_XCHK_UNITS)) \
	$(foreach s,$(XCHK_TOP_SETS),$(addprefix xchk_top/$(s)/,$(XCHK_TOP_TESTS))) \
	$(foreach s,$(XCHK_TOP_PERIOD_SETS),$(addprefix xchk_top/$(s)/,$(XCHK_TOP_PERIOD_TESTS)))
COV_TOP_MISSING_vox_xchk = $(filter-out $(addprefix top-xchk-,$(XCHK_TOP_TESTS)),$(VOX_XCHK_TOP_TESTS))

# ---------------------------------------------------------------- report
.PHONY: coverage $(addprefix coverage-,$(COV_ALL_BLOCKS))
coverage: $(addprefix coverage-,$(COVERAGE_BLOCKS))
$(addprefix coverage-,$(COV_ALL_BLOCKS)): coverage-%: \
		$$(addprefix $(COV_BUILD)/runs/,$$(addsuffix .status,$$(COV_RUNS_$$*)))
	@$(foreach t,$(COV_TOP_SKIPPED_$*),echo "SKIPPED $(t): $(call cov_skip_reason,$(t))";) true
	@[ -z "$(strip $(COV_TOP_MISSING_$*))" ] || { echo "FAIL coverage-$*: top-level tests" \
		"neither run nor skipped with a reason: $(strip $(COV_TOP_MISSING_$*))"; exit 1; }
	@mkdir -p $(COV_BUILD)/$*
	python3 $(COV_SCRIPT) --runs $(COV_BUILD)/runs --out $(COV_BUILD)/$* \
		--exclusions tests/coverage_exclusions_$*.txt \
		$(addprefix --cover-file ,$(COV_COVER_FILE_$*)) \
		--rtl $(filter-out +incdir+%,$(shell cat rtl/$*.f)) -- $(COV_RUNS_$*)
