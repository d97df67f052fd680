# Deliberate one-line RTL faults (tests/mutants/mutants.tsv), each applied to
# its own copy of the tree and run against the test named for it. Those tests
# are prerequisites: a kill counts only where the unmutated tree passes.
MUTANT_JOBS ?= 4
MUTANT_TESTS := $(sort $(shell awk -F'\t' '!/^#/ && $$1 != "id" && $$8 == "killed" {print $$7}' \
	tests/mutants/mutants.tsv))
.PHONY: mutants
mutants: $(MUTANT_TESTS)
	tests/mutants/run_mutants.sh tests/mutants/mutants.tsv $(abspath $(BUILD))/mutants $(MUTANT_JOBS)

# Equivalence proof of one mutant in its copy (run_mutants.sh runs it with
# BUILD=build, where the .eqy file finds the original file under build/gold).
mutant-eqy-%: tests/mutants/%.eqy
	@mkdir -p $(BUILD)/eqy
	@if eqy -f -d $(BUILD)/eqy/$* $< > $(BUILD)/eqy/$*.log 2>&1; then \
		echo "PASS eqy $*"; \
	else tail -n 20 $(BUILD)/eqy/$*.log; echo "FAIL eqy $*"; exit 1; fi
