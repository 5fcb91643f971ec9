# mutants: the one-line RTL faults of tests/cases/echo_check.mutants, each a
# deliberate test bug applied to its own copy of the tree and run against
# the test named in its row (tests/tools/run_mutants). Fails on a survivor
# that is not one of at most two waived rows, on a build error and on a
# wall-clock time-out.
MUTANT_TABLE := tests/cases/echo_check.mutants
MUTANT_JOBS ?= $(JOBS)
export MUTANT_JOBS

.PHONY: mutants
mutants:
	@test -f $(MUTANT_TABLE) || { echo "FAIL mutants: no table $(MUTANT_TABLE)"; exit 1; }
	@mkdir -p $(BUILD)/mutants
	@$(call record,mutants,tests/tools/run_mutants $(MUTANT_TABLE) $(BUILD)/mutants)
