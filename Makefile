# vox blocks build: lint, test, elab for every block (vox_scan and the
# companion blocks in mk/*.mk). Outputs go to build/.
SHELL := /bin/bash
BUILD ?= build
export TMPDIR ?= /tmp

RTL_FILES := $(filter-out +incdir+%,$(shell cat rtl/vox_scan.f))
CHK_FILES := $(shell cat rtl/vox_scan_checkers.f)
DEFS := rtl/vox_scan_defs.vh

# Simulation: assertions on, random initial state (seeded per run by
# run_seeds.sh). Lint warnings are the lint target's job, not the simulator's.
# VSIM_JOBS: threads of each Verilator build; make -jN runs N builds at once,
# so 2 a build, and 1 in the mutant copies (one copy per core).
VSIM_JOBS ?= 2
VSIM_FLAGS := --binary --timing --assert -j $(VSIM_JOBS) -Irtl -Itests/unit/common \
	--x-initial unique --x-assign unique -Wno-lint -Wno-style \
	-CFLAGS -O1

.PHONY: all lint lint-format test elab unit clean test-vox_scan
all: lint test elab

# Blocks: each has rtl/<block>.f, rtl/<block>_checkers.f and a top module of
# its name. mk/<block>.mk adds a companion block (BLOCKS, BLOCK_TESTS) and
# mk/*.mk the closure targets (coverage, formal, mutants, pnr).
BLOCKS := vox_scan
BLOCK_TESTS :=

# ---------------------------------------------------------------- unit tests
# Each tests/unit/<name>/unit.mk (tests/<block>/unit/<name>/unit.mk for a
# companion block) appends <name> to UNITS and sets <name>_SRCS, <name>_TOP,
# <name>_SEEDS and optionally <name>_ARGS.
UNITS :=
include $(sort $(wildcard tests/unit/*/unit.mk))

define UNIT_RULES
$(BUILD)/unit/$(1)/V$$($(1)_TOP): $$($(1)_SRCS) $(DEFS)
	@mkdir -p $$(@D)
	verilator $(VSIM_FLAGS) --top-module $$($(1)_TOP) -Mdir $$(@D) \
		$$($(1)_SRCS) > $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
.PHONY: unit-$(1)
unit-$(1): $(BUILD)/unit/$(1)/V$$($(1)_TOP)
	tests/run_seeds.sh $$< $(BUILD)/unit/$(1)/logs 600 $$($(1)_SEEDS) -- $$($(1)_ARGS)
endef
# vox_scan's units; a companion block's mk/<block>.mk appends its own to
# UNITS (named <block>_<unit>) and lists them in test-<block>.
SCAN_UNITS := $(UNITS)
unit: $(addprefix unit-,$(SCAN_UNITS))

# ---------------------------------------------------------------- lint
# Verilator -Wall and slang on the RTL as Verilog-2005; the bound checkers
# are SystemVerilog and are linted with the design they bind to. Every .v and
# .sv file must be in Verible's format.
HDL_FILES := $(sort $(wildcard rtl/*.v rtl/checkers/*.sv tests/unit/*/*.sv tests/*/unit/*/*.sv \
	tests/netlist/*.sv tests/*/top/*.sv tests/*/*.sv))

# Per block: the design as Verilog-2005, then with its checkers.
define LINT_RULES
.PHONY: lint-$(1)
lint-$(1):
	verilator --lint-only -Wall --default-language 1364-2005 -Irtl \
		$$(filter-out +incdir+%,$$(shell cat rtl/$(1).f)) --top-module $(1)
	@# Checker waivers: checkers observe only part of what they bind to
	@# (UNUSEDSIGNAL); their bookkeeping flops start from a declared value,
	@# legal in a checker that is never synthesized (PROCASSINIT); they sample
	@# asynchronous resets on a clock to time their effect (SYNCASYNCNET).
	verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-PROCASSINIT -Wno-SYNCASYNCNET \
		--assert --timing -Irtl \
		$$(filter-out +incdir+%,$$(shell cat rtl/$(1).f)) $$(shell cat rtl/$(1)_checkers.f) \
		--top-module $(1)
	slang --std 1364-2005 -Irtl --top $(1) -Werror $$(filter-out +incdir+%,$$(shell cat rtl/$(1).f))
	slang -Irtl --top $(1) -Werror $$(filter-out +incdir+%,$$(shell cat rtl/$(1).f)) \
		$$(shell cat rtl/$(1)_checkers.f)
	@echo "PASS lint-$(1)"

# Yosys reads the whole block and must find no latch, no combinational loop
# and no undriven or multiply driven net.
.PHONY: elab-$(1)
elab-$(1):
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$(1).log \
		-p "read_slang -f rtl/$(1).f --top $(1); hierarchy -check -top $(1); script flow/elab.ys"
	@echo "PASS elab-$(1)"
endef

lint-format:
	@bad=0; for f in $(HDL_FILES); do \
		verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "not in Verible format: $$f"; bad=1; }; \
	done; exit $$bad
	@echo "PASS lint-format"

# ---------------------------------------------------------------- top level
TOP_TESTS :=
include $(sort $(wildcard tests/top/*.mk))

test-vox_scan: unit $(TOP_TESTS)

# Companion blocks and closure targets.
include $(sort $(wildcard mk/*.mk))

$(foreach u,$(UNITS),$(eval $(call UNIT_RULES,$(u))))
$(foreach b,$(BLOCKS),$(eval $(call LINT_RULES,$(b))))
lint: $(addprefix lint-,$(BLOCKS)) lint-format
	@echo "PASS lint"
elab: $(addprefix elab-,$(BLOCKS))
	@echo "PASS elab"

test: test-vox_scan $(BLOCK_TESTS)

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------- synthesis (outside CI)
# synth-timing-<block> uses flow/<block>_config.mk and constraints/<block>.sdc.
.PHONY: synth-timing
synth-timing: synth-timing-vox_scan
synth-timing-%:
	flow/synth_timing.sh $* $(BUILD)

# Placement and clock-tree synthesis with the flow's repair (outside CI).
.PHONY: cts-timing
cts-timing: cts-timing-vox_scan
cts-timing-%:
	flow/cts_timing.sh $* $(BUILD)
