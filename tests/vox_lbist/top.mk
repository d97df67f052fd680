# vox_lbist top-level tests: the block driving a real vox_scan through a
# fault-injecting pad model (tests/vox_lbist/top), both with their bound
# checkers, Verilated once per parameter set; each top-lbist-<test> runs its
# scenario (+test=<test>) at its sets on fixed named seeds. Sets: the
# defaults, the second vox_scan set of tests/top/params.mk (20 pins, 3
# inputs, 8-bit IR, other opcodes and IDCODE, threshold 200, nonzero safe
# set), and the defaults with vox_lbist expecting another IDCODE (badid).
# Scenarios: pass (fault-free, masks none/all/random, every pattern set,
# external TCK stopped or running, the cycle-budget FIGURE), faults (pad
# faults against the diagnosis model), chain (TDO stuck from Capture-IR, the
# IDCODE or the BYPASS scan), abort, reset (rst_sys in a run), guard (a real
# target trip and a forced guard level), extclk (external TCK at take and
# hand-back), trst (ext_trst_n held low at takeover, pulses while owned),
# badid; abort_mask and guard_mask (drive mask 0x0001 with the core
# enabling every pin, an ABORT or a forced guard level swept across PATTERNS
# scan entries, and an ABORT across the run: pins outside the mask never
# enabled while test-owned), stale_trip (a guard trip left from before the run,
# the target's own and forced levels that drop at or after the TRST: a
# full pass; a level raised in INTEGRITY or PATTERNS: GUARD), abort_done
# (ABORT over the last edges of a passing run: accepted before the edge
# that raises done, refused with code 7 at or after it). Every run of pass,
# faults, extclk and abort_done, the stale-trip runs of stale_trip and the
# run without a stop of abort_mask and guard_mask also check the command
# words on the engine's s_cmd against the program.
LBIST_TOP_SETS := default p2 badid
LBIST_TOP_PARAMS_default :=
LBIST_TOP_PARAMS_p2 := -GN_BIDIR=20 -GN_IN=3 -GIR_LEN=8 -GIDCODE="32'h2E7F3A95" \
	-GIDCODE_OP="8'hE1" -GSAMPLE_OP="8'h5A" -GEXTEST_OP="8'h9C" -GSTALL_CYCLES=200 \
	-GSAFE_O="20'h5A3C9" -GSAFE_OE="20'hC3F0F"
LBIST_TOP_PARAMS_badid := -GLB_IDCODE="32'h1B5CA0C5"
# Scenarios and the sets each runs at.
LBIST_TOP_TESTS := pass faults chain abort reset guard extclk trst badid \
	abort_mask guard_mask stale_trip abort_done
lbist_top_sets_pass := default p2
lbist_top_sets_faults := default p2
lbist_top_sets_chain := default p2
lbist_top_sets_abort := default p2
lbist_top_sets_reset := default p2
lbist_top_sets_guard := default p2
lbist_top_sets_extclk := default p2
lbist_top_sets_trst := default p2
lbist_top_sets_badid := badid
lbist_top_sets_abort_mask := default
lbist_top_sets_guard_mask := default
lbist_top_sets_stale_trip := default
lbist_top_sets_abort_done := default
LBIST_TOP_SEEDS := 1 2 20261219
# Per-run time limit in seconds (a wall-clock limit is no pass; the
# testbench's own cycle watchdog stops a hung run first).
LBIST_TOP_TIMEOUT := 300

LBIST_TOP_SRCS := $(filter-out +incdir+%,$(shell cat rtl/vox_lbist.f)) \
	$(shell cat rtl/vox_lbist_checkers.f) \
	$(filter-out +incdir+%,$(shell cat rtl/vox_scan.f)) $(shell cat rtl/vox_scan_checkers.f) \
	tests/vox_lbist/top/tb_lbist_top.sv
LBIST_TOP_SRCS := $(sort $(LBIST_TOP_SRCS))

define LBIST_TOP_SET_RULES
$(BUILD)/lbist_top/$(1)/Vtb_lbist_top: $(LBIST_TOP_SRCS) $(wildcard rtl/*.vh)
	@mkdir -p $$(@D)
	verilator $(VSIM_FLAGS) --top-module tb_lbist_top $(LBIST_TOP_PARAMS_$(1)) -Mdir $$(@D) \
		$(LBIST_TOP_SRCS) > $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
endef
$(foreach s,$(LBIST_TOP_SETS),$(eval $(call LBIST_TOP_SET_RULES,$(s))))

# Seeds of one test at one set: LBIST_TOP_SEEDS unless the test names its
# own in LBIST_TOP_SEEDS_<test>_<set> (a seed written N:xfail is a known
# failure listed in the README).
lbist_top_seeds = $(or $(LBIST_TOP_SEEDS_$(1)_$(2)),$(LBIST_TOP_SEEDS))

define LBIST_TOP_TEST_RULES
VOX_LBIST_TOP_TESTS += top-lbist-$(1)
.PHONY: top-lbist-$(1)
top-lbist-$(1): $(foreach s,$(lbist_top_sets_$(1)),$(BUILD)/lbist_top/$(s)/Vtb_lbist_top)
	@status=0; $(foreach s,$(lbist_top_sets_$(1)),tests/run_seeds.sh \
		$(BUILD)/lbist_top/$(s)/Vtb_lbist_top $(BUILD)/lbist_top/$(s)/logs/$(1) \
		$(LBIST_TOP_TIMEOUT) $(call lbist_top_seeds,$(1),$(s)) -- +test=$(1) || status=1;) \
	exit $$$$status
endef
$(foreach t,$(LBIST_TOP_TESTS),$(eval $(call LBIST_TOP_TEST_RULES,$(t))))
