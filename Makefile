# echo-check and its companion blocks: lint, unit and top-level tests,
# elaboration checks and proofs.
SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

# Every block has rtl/<block>/<block>.f (the file list every tool reads) and
# a top module of the same name; echo_check is the sequencer, the others are
# its companion blocks.
BLOCKS := $(sort $(patsubst rtl/%/,%,$(dir $(wildcard rtl/*/*.f))))
block_f = rtl/$(1)/$(1).f
RTL_F := $(call block_f,echo_check)
TOP := echo_check
BUILD := build
JOBS ?= $(shell nproc)
RUN_TIMEOUT ?= 900
export RUN_TIMEOUT
# ccache, where installed, shares the compiled Verilator runtime and
# unchanged model files between bench builds (and the mutant copies).
export OBJCACHE ?= $(shell command -v ccache 2> /dev/null)
export CCACHE_BASEDIR ?= $(CURDIR)

# Every bench folder holds tb.f: its sources (RTL files it needs first) and
# --top-module. tests/<block>/unit/<unit>/ is bench <unit>;
# tests/<block>/top/ and tests/<block>/upset/ are <block>_top and
# <block>_upset; tests/<block>/top_<name>/ is bench <block>_top_<name>, the
# top bench built with another CFG. Its run list is
# tests/cases/<bench>.runs, one run a line.
BENCH_DIRS := $(patsubst %/tb.f,%,$(sort $(wildcard tests/*/unit/*/tb.f tests/*/top/tb.f tests/*/top_*/tb.f tests/*/upset/tb.f)))
bench_name = $(if $(filter top top_% upset,$(notdir $(1))),$(word 2,$(subst /, ,$(1)))_$(notdir $(1)),$(notdir $(1)))
$(foreach d,$(BENCH_DIRS),$(eval BENCH_DIR_$(call bench_name,$(d)) := $(d)))
ALL_BENCHES := $(foreach d,$(BENCH_DIRS),$(call bench_name,$(d)))
# The long benches start first: upset campaigns, then the top benches.
LONG_BENCHES := $(filter %_upset,$(ALL_BENCHES)) \
  $(foreach b,$(ALL_BENCHES),$(if $(filter %_top,$(b))$(findstring _top_,$(b)),$(b)))
BENCHES := $(LONG_BENCHES) $(filter-out $(LONG_BENCHES),$(ALL_BENCHES))

# Random initial state and assertions in every test build.
SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
             -Wno-DECLFILENAME -O2 -j 2

SV_FILES := $(shell find rtl tests formal -name '*.sv' 2>/dev/null | sort)

.PHONY: all lint lint-format test elab formal clean \
        $(addprefix test-,$(BENCHES)) $(addprefix build-,$(BENCHES)) $(addprefix lint-verilator-,$(BLOCKS)) \
        $(addprefix lint-slang-,$(BLOCKS)) $(addprefix elab-,$(BLOCKS)) elab-redundancy

all: lint test elab

# ---------------------------------------------------------------------------
# lint: Verilator -Wall, slang, Verible format check (waivers in lint.vlt)
# ---------------------------------------------------------------------------
lint: $(addprefix lint-verilator-,$(BLOCKS)) $(addprefix lint-slang-,$(BLOCKS)) lint-format

# record = run a command, append PASS/FAIL <name> to build/check_results.txt
record = mkdir -p $(BUILD); if $(2); then echo "PASS $(1)" >> $(BUILD)/check_results.txt; \
  else echo "FAIL $(1)" >> $(BUILD)/check_results.txt; exit 1; fi

# A block's waivers are its own lint.vlt and the shared primitives' one.
lint_waivers = $(wildcard rtl/common/lint.vlt rtl/$(1)/lint.vlt)
# Both views are linted: simulation (assertions in) and synthesis
# (-DSYNTHESIS, assertion-only code out), so neither hides unused signals.
$(addprefix lint-verilator-,$(BLOCKS)): lint-verilator-%:
	@$(call record,lint-verilator-$*,verilator --lint-only -Wall $(call lint_waivers,$*) -f $(call block_f,$*) --top-module $*)
	@$(call record,lint-verilator-$*-synthesis,verilator --lint-only -Wall -DSYNTHESIS $(call lint_waivers,$*) -f $(call block_f,$*) --top-module $*)

# slang: every warning is an error, except a package's unused items: each
# package carries its specification's full set of constants and helpers.
SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-unused-package-subroutine -Wno-unused-package-typedef
$(addprefix lint-slang-,$(BLOCKS)): lint-slang-%:
	@$(call record,lint-slang-$*,slang --top $* -Weverything $(SLANG_WAIVERS) -Werror -q -f $(call block_f,$*))
	@$(call record,lint-slang-$*-synthesis,slang -DSYNTHESIS --top $* -Weverything $(SLANG_WAIVERS) -Werror -q -f $(call block_f,$*))

lint-format:
	@$(call record,lint-format,verible-verilog-format --verify --inplace $(SV_FILES))

# ---------------------------------------------------------------------------
# test: every bench, every run of its run list; benches build and run side
# by side (tests/tools/run_bench runs a bench's lines RUN_JOBS at a time)
# ---------------------------------------------------------------------------
RUN_JOBS ?= 2
export RUN_JOBS
test:
	@test -n "$(BENCHES)" || { mkdir -p $(BUILD); echo "FAIL test: no bench" | tee $(BUILD)/test_results.txt; exit 1; }
	@rm -f $(addprefix $(BUILD)/,$(addsuffix /results.txt,$(BENCHES)))
	@$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target $(addprefix test-,$(BENCHES)) || true
	@mkdir -p $(BUILD); for b in $(BENCHES); do \
	  cat $(BUILD)/$$b/results.txt 2> /dev/null || echo "FAIL $$b no results"; \
	done > $(BUILD)/test_results.txt
	@awk '/^PASS/{p++} /^FAIL/{f++} END{printf "test: %d passed, %d failed\n", p, f; exit (f>0 || p==0)}' \
	  $(BUILD)/test_results.txt

# build-<bench> builds the simulator only (mutant runs reuse it on a copy).
$(addprefix build-,$(BENCHES)): build-%:
	@mkdir -p $(BUILD)/$*
	@verilator $(SIM_FLAGS) -f $(BENCH_DIR_$*)/tb.f --Mdir $(BUILD)/$*/obj -o ../sim \
	  > $(BUILD)/$*/build.log 2>&1 || { tail -n 40 $(BUILD)/$*/build.log; \
	  echo "FAIL $* build (log $(BUILD)/$*/build.log)" | tee $(BUILD)/$*/results.txt; exit 1; }

$(addprefix test-,$(BENCHES)): test-%:
	@mkdir -p $(BUILD)/$*; rm -f $(BUILD)/$*/run*.log $(BUILD)/$*/run*.result; : > $(BUILD)/$*/results.txt
	@$(MAKE) --no-print-directory build-$*
	@tests/tools/run_bench $* $(BUILD)/$*/sim tests/cases/$*.runs $(BUILD)/$*

# ---------------------------------------------------------------------------
# elab: Yosys reads the whole design; no latch, loop, undriven or multi-driven
# ---------------------------------------------------------------------------
elab_script = read_slang -DSYNTHESIS -f $(call block_f,$(1)) --top $(1); \
  hierarchy -check -top $(1); proc; flatten; opt_clean; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  check -assert -noinit; stat
# The redundancy the upset policy relies on must survive synthesis: three
# output-port copies and their three commit registers, three chains in each
# reset synchronizer, two fault flops, two switch copies, one PC, bank
# and register file per machine and the store write register's two bank
# bits (merged duplicates would be a single point).
keep_count = select -assert-count $(2) w:$(1) %ci1 t:$$_DFF* %i;
REDUNDANCY_SCRIPT := read_slang -DSYNTHESIS -f $(RTL_F) --top $(TOP); \
  synth -flatten -top $(TOP) -noabc; \
  $(call keep_count,u_out.copy_q,384) $(call keep_count,u_out.commit_q,63) \
  $(call keep_count,u_rst_sync.sync_q,6) \
  $(call keep_count,u_fault.fault_a_q,1) $(call keep_count,u_fault.fault_b_q,1) \
  $(call keep_count,u_switch_a.status_q,14) $(call keep_count,u_switch_b.status_q,14) \
  $(call keep_count,u_pipe.pc_q,6) $(call keep_count,u_shadow.pc_q,6) \
  $(call keep_count,u_pipe.bank_q,1) $(call keep_count,u_shadow.bank_q,1) \
  $(call keep_count,u_pipe.u_rf.mem_q,384) $(call keep_count,u_shadow.u_rf.mem_q,384) \
  $(call keep_count,u_store.write_bank*_q,2)
elab: $(addprefix elab-,$(BLOCKS)) elab-redundancy

$(addprefix elab-,$(BLOCKS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@$(call record,elab-$*,TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log -p '$(call elab_script,$*)')
	@echo "elab: $* elaborated; no latch, combinational loop, undriven or multiply driven net"

elab-redundancy:
	@mkdir -p $(BUILD)/elab
	@$(call record,elab-redundancy,TMPDIR=/tmp yosys -q -l $(BUILD)/elab/redundancy.log -p '$(REDUNDANCY_SCRIPT)')
	@echo "elab: redundant flops kept through generic synthesis (voted ports, fault pair, switch pair, both machines)"

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------------------
# formal: every formal/<block>/*.sby must PASS; a name ending in _xfail
# must end in FAIL (the solver has to find the counterexample).
# ---------------------------------------------------------------------------
SBY_FILES := $(sort $(wildcard formal/*/*.sby))
FORMAL_NAMES := $(basename $(notdir $(SBY_FILES)))
FORMAL_JOBS ?= $(JOBS)
.PHONY: $(addprefix formal-,$(FORMAL_NAMES))

# Proofs are independent: make formal runs FORMAL_JOBS of them side by side.
formal:
	@test -n "$(SBY_FILES)" || { mkdir -p $(BUILD); echo "FAIL formal: no .sby file" | tee -a $(BUILD)/check_results.txt; exit 1; }
	@mkdir -p $(BUILD)/formal; rm -f $(BUILD)/formal/*.result
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_NAMES)) || true
	@for n in $(FORMAL_NAMES); do cat $(BUILD)/formal/$$n.result 2> /dev/null || echo "FAIL $$n gave no result"; \
	done > $(BUILD)/formal/results.txt
	@cat $(BUILD)/formal/results.txt; sed 's/^\([A-Z]*\) \([^ ]*\).*/\1 formal-\2/' $(BUILD)/formal/results.txt >> $(BUILD)/check_results.txt
	@awk '/^PASS/{p++} /^FAIL/{f++} END{printf "formal: %d passed, %d failed\n", p, f; exit (f > 0 || p == 0)}' $(BUILD)/formal/results.txt

$(addprefix formal-,$(FORMAL_NAMES)): formal-%:
	@f=$(filter %/$*.sby,$(SBY_FILES)); dir=$(BUILD)/formal/$*; rm -rf $$dir; mkdir -p $(BUILD)/formal; \
	start=$$(date +%s); TMPDIR=/tmp timeout 3600 sby -f -d $$dir $$f > $(BUILD)/formal/$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/formal/$*.log | tail -n 1); \
	engine=$$(sed -n 's/.*summary: engine_[0-9]* (\(.*\)) returned.*/\1/p' $(BUILD)/formal/$*.log | head -n 1); \
	mode=$$(awk '/^mode/{print $$2}' $$f | head -n 1); depth=$$(awk '/^depth/{print $$2}' $$f | head -n 1); \
	case $* in *_xfail) want=FAIL;; *) want=PASS;; esac; \
	if [ "$$status" = "$$want" ]; then verdict=PASS; else verdict=FAIL; fi; \
	printf '%s %-28s mode %-5s depth %-3s engine %-18s result %s (expected %s) %s s\n' \
	  $$verdict $* "$$mode" "$${depth:-none}" "$${engine:-none}" "$${status:-NONE}" $$want $$seconds \
	  > $(BUILD)/formal/$*.result; test $$verdict = PASS

# Targets that stand apart (upset campaign, coverage, layout) have their
# own fragments.
-include $(sort $(wildcard mk/*.mk))
