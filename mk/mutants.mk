# Deliberate one-line RTL faults, a table per block (tests/mutants/<block>.tsv),
# each applied to its own copy of the tree and run against the test named for
# it. Those tests run first on the unmutated tree: a kill counts only where
# the unmutated tree passes. make mutants runs every table present,
# mutants-<block> one. Copies run MUTANT_JOBS at a time, each a single make
# job with single-threaded Verilator builds: one copy per core.
MUTANT_JOBS ?= $(shell nproc)
MUTANT_BLOCKS := $(basename $(notdir $(sort $(wildcard tests/mutants/vox_*.tsv))))
# Test targets of a block's killed rows.
mutant_tests = $(sort $(shell awk -F'\t' '!/^\#/ && $$1 != "id" && $$8 == "killed" {print $$7}' \
	tests/mutants/$(1).tsv))

# $(1): blocks. The prerequisite tests run in parallel as well.
define MUTANT_RUN
	$(MAKE) --no-print-directory -j$(MUTANT_JOBS) VSIM_JOBS=1 BUILD=$(BUILD) \
		$(foreach b,$(1),$(call mutant_tests,$(b)))
	tests/mutants/run_mutants.sh $(abspath $(BUILD))/mutants $(MUTANT_JOBS) \
		$(foreach b,$(1),tests/mutants/$(b).tsv)
endef

.PHONY: mutants $(addprefix mutants-,$(MUTANT_BLOCKS))
mutants:
	@[ -n "$(MUTANT_BLOCKS)" ] || { echo "FAIL mutants: no table in tests/mutants"; exit 1; }
	$(call MUTANT_RUN,$(MUTANT_BLOCKS))
define MUTANT_BLOCK_RULE
mutants-$(1):
	$(call MUTANT_RUN,$(1))
endef
$(foreach b,$(MUTANT_BLOCKS),$(eval $(call MUTANT_BLOCK_RULE,$(b))))

# Equivalence proof of one mutant in its copy (run_mutants.sh runs it with
# BUILD=build, where the .eqy file finds the original file under build/gold),
# named mutant-eqy-<block>_<id>.
mutant-eqy-%: tests/mutants/%.eqy
	@mkdir -p $(BUILD)/eqy
	@if eqy -f -d $(BUILD)/eqy/$* $< > $(BUILD)/eqy/$*.log 2>&1; then \
		echo "PASS eqy $*"; \
	else tail -n 20 $(BUILD)/eqy/$*.log; echo "FAIL eqy $*"; exit 1; fi
