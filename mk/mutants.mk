# mutants: the one-line RTL faults of each block's table
# tests/cases/<block>.mutants, deliberate test bugs each applied to its own
# copy of the tree and run against the test named in its row
# (tests/tools/run_mutants). A block takes part when it has a table. A
# block fails on a survivor that is not one of at most two waived rows, on
# a build error and on a wall-clock time-out. make mutants-<block> does one
# block; make mutants every block, the tables side by side, each running
# MUTANT_JOBS of its rows at a time.
MUTANT_BLOCKS := $(strip $(foreach b,$(BLOCKS),$(if $(wildcard tests/cases/$(b).mutants),$(b))))
mutant_table = tests/cases/$(1).mutants
MUTANT_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))
export MUTANT_JOBS

.PHONY: mutants $(addprefix mutants-,$(MUTANT_BLOCKS))

$(addprefix mutants-,$(MUTANT_BLOCKS)): mutants-%:
	@mkdir -p $(BUILD)/mutants/$*
	@$(call record,mutants-$*,tests/tools/run_mutants $(call mutant_table,$*) $(BUILD)/mutants/$*)

mutants:
	@test -n "$(MUTANT_BLOCKS)" || { mkdir -p $(BUILD); echo "FAIL mutants: no table tests/cases/<block>.mutants" \
	  | tee -a $(BUILD)/check_results.txt; exit 1; }
	@echo "mutants: tables of $(MUTANT_BLOCKS); no table for $(or $(filter-out $(MUTANT_BLOCKS),$(BLOCKS)),none)"
	@$(MAKE) --no-print-directory -k -j $(words $(MUTANT_BLOCKS)) --output-sync=target $(addprefix mutants-,$(MUTANT_BLOCKS))
