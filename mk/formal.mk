# make formal: SymbiYosys proofs of vox_scan's key control properties, one
# formal/<unit>.sby per unit with its harness formal/<unit>_props.sv. Each
# task is a target of its own (formal-<unit>-<task>, grouped as
# formal-<unit>); it passes only if sby exits 0 within the time limit and the
# task's status file says PASS, so a failed, undecided (UNKNOWN), erroring or
# timed-out proof fails. formal also fails if a .sby lists other tasks than
# the ones below, or if any of these left no PASS.
FORMAL_BUILD := $(BUILD)/formal
# Wall-clock limit per task in seconds; the slowest proof takes under a
# minute on this machine.
FORMAL_TIMEOUT := 300

# Units per block; a companion block's unit carries its block's short name
# (formal/fmon_<unit>.sby, formal/xchk_<unit>.sby). make formal proves the
# blocks of FORMAL_BLOCKS (released blocks); formal-<block> one block, which
# fails if it lists no unit.
FORMAL_BLOCKS := vox_scan vox_fmon vox_xchk
FORMAL_UNITS_vox_scan := tap_ctrl ir pad_mux stall_guard cfg_ctrl evt_fifo evt_arb
FORMAL_UNITS_vox_fmon := fmon_bundle_sync fmon_verdict
FORMAL_UNITS_vox_xchk := xchk_compare xchk_bucket xchk_selftest xchk_core xchk_cfg_ctrl
FORMAL_UNITS := $(FORMAL_UNITS_vox_scan) $(FORMAL_UNITS_vox_fmon) $(FORMAL_UNITS_vox_xchk)
FORMAL_TASKS_tap_ctrl := prove
FORMAL_TASKS_ir := len5 len3 len8
FORMAL_TASKS_pad_mux := n16 n1
# stall_guard: unsuffixed threshold 8 to 12 (abc pdr), _t64, _t800k and
# _legal (64 to 2^20 - 1) by k-induction, covers at 8 to 12 and at 64.
FORMAL_TASKS_stall_guard := trip trip_local no_trip no_trip_margin \
	trip_t64 trip_local_t64 no_trip_t64 no_trip_margin_t64 \
	trip_t800k trip_local_t800k no_trip_t800k no_trip_margin_t800k \
	trip_legal trip_local_legal no_trip_legal no_trip_margin_legal \
	trip_cover no_trip_cover no_trip_margin_cover \
	trip_cover_t64 no_trip_cover_t64 no_trip_margin_cover_t64
FORMAL_TASKS_cfg_ctrl := n16 n20 n16_cover
FORMAL_TASKS_evt_fifo := evt order order_cover
FORMAL_TASKS_evt_arb := prove cover
# vox_xchk: compare, bucket and self-test at 1 to 3 pins (abc pdr), cfg_ctrl
# at 16 and 20 pins (k-induction), the checking core (skew line, compare,
# bucket, self-test wired as in the top level) at 2 pins SKEW 2 and 1 pin
# SKEW 0.
FORMAL_TASKS_xchk_compare := n3 n1
FORMAL_TASKS_xchk_bucket := n3
FORMAL_TASKS_xchk_selftest := n3 n1
FORMAL_TASKS_xchk_core := n2s2 n1s0
FORMAL_TASKS_xchk_cfg_ctrl := n16 n20
# vox_fmon: the bundle handshake with both clocks and resets free (resets of
# at least 1 and at least 4 edges), the verdict unit from rst_ref and from any
# state (upsets).
FORMAL_TASKS_fmon_bundle_sync := prove prove_rst4 cover
FORMAL_TASKS_fmon_verdict := prove upset cover

formal_runs = $(foreach u,$(1),$(addprefix $(u)_,$(FORMAL_TASKS_$(u))))

# The harnesses are SystemVerilog like the checkers and kept in Verible's
# format by lint-format.
HDL_FILES += $(sort $(wildcard formal/*.sv))

# $(1) unit, $(2) task.
define FORMAL_TASK_RULE
.PHONY: formal-$(1)-$(2)
formal-$(1)-$(2):
	@mkdir -p $(FORMAL_BUILD)
	@start=$$$$(date +%s); \
	timeout --kill-after=10 $(FORMAL_TIMEOUT) sby -f -j 1 -d $(FORMAL_BUILD)/$(1)_$(2) \
		formal/$(1).sby $(2) > $(FORMAL_BUILD)/$(1)_$(2).log 2>&1; rc=$$$$?; \
	status=$$$$(cut -d' ' -f1 $(FORMAL_BUILD)/$(1)_$(2)/status 2>/dev/null); \
	secs=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$rc -eq 0 ] && [ "$$$$status" = PASS ]; then \
		echo "PASS formal-$(1)-$(2) ($$$${secs} s)"; \
	else \
		echo "FAIL formal-$(1)-$(2): rc=$$$$rc status=$$$${status:-none} after $$$${secs} s" \
			"(log: $(FORMAL_BUILD)/$(1)_$(2).log)"; \
		grep -E 'Assert failed|failed assertion|Unreached|ERROR|error:' \
			$(FORMAL_BUILD)/$(1)_$(2).log | head -n 20; \
		exit 1; \
	fi
endef

define FORMAL_UNIT_RULE
.PHONY: formal-$(1)
formal-$(1): $(addprefix formal-$(1)-,$(FORMAL_TASKS_$(1)))
$(foreach t,$(FORMAL_TASKS_$(1)),$(eval $(call FORMAL_TASK_RULE,$(1),$(t))))
endef

$(foreach u,$(FORMAL_UNITS),$(eval $(call FORMAL_UNIT_RULE,$(u))))

# Every .sby in formal/ is a unit above, and its [tasks] section lists
# exactly the tasks above: a task added or renamed in one place only fails.
.PHONY: formal-tasks
formal-tasks:
	@bad=0; \
	for f in formal/*.sby; do \
		case " $(FORMAL_UNITS) " in *" $$(basename $$f .sby) "*) ;; \
		*) echo "FAIL formal-tasks: $$f is not in FORMAL_UNITS"; bad=1;; esac; \
	done; \
	$(foreach u,$(FORMAL_UNITS),listed="$$(awk '/^\[/ { in_tasks = ($$0 == "[tasks]"); next } \
		in_tasks && NF && $$1 !~ /^#/ { print $$1 }' formal/$(u).sby 2>/dev/null | LC_ALL=C sort | xargs)"; \
		[ "$$listed" = "$(sort $(FORMAL_TASKS_$(u)))" ] || { \
		echo "FAIL formal-tasks: formal/$(u).sby lists '$$listed', expected '$(sort $(FORMAL_TASKS_$(u)))'"; \
		bad=1; };) \
	exit $$bad

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_BLOCKS))
$(foreach b,vox_scan vox_fmon vox_xchk,$(eval formal-$(b): formal-tasks $(addprefix formal-,$(FORMAL_UNITS_$(b)))))
.PHONY: formal-vox_scan formal-vox_fmon formal-vox_xchk
formal-vox_scan formal-vox_fmon formal-vox_xchk: formal-%:
	@[ -n "$(strip $(FORMAL_UNITS_$*))" ] || { echo "FAIL formal-$*: no proofs listed"; exit 1; }
	@bad=0; for run in $(call formal_runs,$(FORMAL_UNITS_$*)); do \
		status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$run/status 2>/dev/null); \
		[ "$$status" = PASS ] || { echo "FAIL formal-$*: $$run left status '$${status:-none}'"; bad=1; }; \
	done; exit $$bad
	@echo "PASS formal-$* ($(words $(call formal_runs,$(FORMAL_UNITS_$*))) tasks)"
