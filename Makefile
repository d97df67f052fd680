# vox_scan build: lint, test, elab. Outputs go to build/.
SHELL := /bin/bash
BUILD ?= build
export TMPDIR ?= /tmp

RTL_FILES := $(filter-out +incdir+%,$(shell cat rtl/vox_scan.f))
CHK_FILES := $(shell cat rtl/checkers.f)
DEFS := rtl/vox_scan_defs.vh

# Simulation: assertions on, random initial state (seeded per run by
# run_seeds.sh). Lint warnings are the lint target's job, not the simulator's.
VSIM_FLAGS := --binary --timing --assert -j 0 -Irtl -Itests/unit/common \
	--x-initial unique --x-assign unique -Wno-lint -Wno-style \
	-CFLAGS -O1

.PHONY: all lint test elab unit clean
all: lint test elab

# ---------------------------------------------------------------- unit tests
# Each tests/unit/<name>/unit.mk appends <name> to UNITS and sets
# <name>_SRCS, <name>_TOP, <name>_SEEDS and optionally <name>_ARGS.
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
$(foreach u,$(UNITS),$(eval $(call UNIT_RULES,$(u))))

unit: $(addprefix unit-,$(UNITS))

# ---------------------------------------------------------------- lint
# Verilator -Wall and slang on the RTL as Verilog-2005; the bound checkers
# are SystemVerilog and are linted with the design they bind to. Every .v and
# .sv file must be in Verible's format.
HDL_FILES := $(sort $(wildcard rtl/*.v rtl/checkers/*.sv tests/unit/*/*.sv))

lint:
	verilator --lint-only -Wall --default-language 1364-2005 -Irtl \
		$(RTL_FILES) --top-module vox_scan
	@# Checker waivers: checkers observe only part of what they bind to
	@# (UNUSEDSIGNAL); their bookkeeping flops start from a declared value,
	@# legal in a checker that is never synthesized (PROCASSINIT); they sample
	@# trst_n on a clock to time its effect (SYNCASYNCNET).
	verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-PROCASSINIT -Wno-SYNCASYNCNET \
		--assert --timing -Irtl \
		$(RTL_FILES) $(CHK_FILES) --top-module vox_scan
	slang --std 1364-2005 -Irtl --top vox_scan -Werror $(RTL_FILES)
	slang -Irtl --top vox_scan -Werror $(RTL_FILES) $(CHK_FILES)
	@bad=0; for f in $(HDL_FILES); do \
		verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "not in Verible format: $$f"; bad=1; }; \
	done; exit $$bad
	@echo "PASS lint"

# ---------------------------------------------------------------- elab
# Yosys reads the whole design and must find no latch, no combinational loop
# and no undriven or multiply driven net.
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s flow/elab.ys
	@echo "PASS elab"

# ---------------------------------------------------------------- top level
TOP_TESTS :=
include $(sort $(wildcard tests/top/*.mk))

test: unit $(TOP_TESTS)

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------- synthesis (outside CI)
.PHONY: synth-timing
synth-timing:
	flow/synth_timing.sh

# Placement and clock-tree synthesis with the flow's repair (outside CI).
.PHONY: cts-timing
cts-timing:
	flow/cts_timing.sh
