# echo-check: lint, unit and top-level tests, elaboration checks and proofs.
SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

RTL_F := rtl/echo_check/echo_check.f
RTL_SRCS := $(shell cat $(RTL_F))
TOP := echo_check
BUILD := build
JOBS ?= $(shell nproc)
RUN_TIMEOUT ?= 900

# Every bench folder holds tb.f: its sources (RTL files it needs first) and
# --top-module. Its run list is tests/cases/<bench>.runs, one run a line.
UNIT_BENCHES := $(notdir $(patsubst %/,%,$(dir $(wildcard tests/echo_check/unit/*/tb.f))))
TOP_BENCHES := $(if $(wildcard tests/echo_check/top/tb.f),echo_check_top)
BENCHES := $(UNIT_BENCHES) $(TOP_BENCHES)
bench_dir = $(if $(filter echo_check_top,$(1)),tests/echo_check/top,tests/echo_check/unit/$(1))

# Random initial state and assertions in every test build.
SIM_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
             -Wno-DECLFILENAME -O2 -j $(JOBS)

SV_FILES := $(shell find rtl tests formal -name '*.sv' 2>/dev/null | sort)

.PHONY: all lint lint-verilator lint-slang lint-format test elab formal clean \
        $(addprefix test-,$(BENCHES))

all: lint test elab

# ---------------------------------------------------------------------------
# lint: Verilator -Wall, slang, Verible format check (waivers in lint.vlt)
# ---------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-format

# record = run a command, append PASS/FAIL <name> to build/check_results.txt
record = mkdir -p $(BUILD); if $(2); then echo "PASS $(1)" >> $(BUILD)/check_results.txt; \
  else echo "FAIL $(1)" >> $(BUILD)/check_results.txt; exit 1; fi

lint-verilator:
	@$(call record,lint-verilator,verilator --lint-only -Wall rtl/echo_check/lint.vlt -f $(RTL_F) --top-module $(TOP))

# slang: every warning is an error, except the package's unused items: the
# package carries the specification's full set of constants and helpers.
SLANG_WAIVERS := -Wno-unused-package-parameter -Wno-unused-package-subroutine -Wno-unused-package-typedef
lint-slang:
	@$(call record,lint-slang,slang --top $(TOP) -Weverything $(SLANG_WAIVERS) -Werror -q -f $(RTL_F))

lint-format:
	@$(call record,lint-format,verible-verilog-format --verify --inplace $(SV_FILES))

# ---------------------------------------------------------------------------
# test: every bench, every run of its run list
# ---------------------------------------------------------------------------
test:
	@test -n "$(BENCHES)" || { mkdir -p $(BUILD); echo "FAIL test: no bench" | tee $(BUILD)/test_results.txt; exit 1; }
	@rm -f $(addprefix $(BUILD)/,$(addsuffix /results.txt,$(BENCHES)))
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(BENCHES)) || true
	@mkdir -p $(BUILD); for b in $(BENCHES); do \
	  cat $(BUILD)/$$b/results.txt 2> /dev/null || echo "FAIL $$b no results"; \
	done > $(BUILD)/test_results.txt
	@awk '/^PASS/{p++} /^FAIL/{f++} END{printf "test: %d passed, %d failed\n", p, f; exit (f>0 || p==0)}' \
	  $(BUILD)/test_results.txt

$(addprefix test-,$(BENCHES)): test-%:
	@mkdir -p $(BUILD)/$*; : > $(BUILD)/$*/results.txt
	@verilator $(SIM_FLAGS) -f $(call bench_dir,$*)/tb.f --Mdir $(BUILD)/$*/obj -o ../sim \
	  > $(BUILD)/$*/build.log 2>&1 || { tail -n 40 $(BUILD)/$*/build.log; \
	  echo "FAIL $* build (log $(BUILD)/$*/build.log)" | tee $(BUILD)/$*/results.txt; exit 1; }
	@runs=tests/cases/$*.runs; \
	test -f $$runs || { echo "FAIL $* no run list $$runs" | tee $(BUILD)/$*/results.txt; exit 1; }; \
	n=0; bad=0; \
	while read -r args; do \
	  case "$$args" in ''|'#'*) continue;; esac; n=$$((n+1)); log=$(BUILD)/$*/run$$n.log; \
	  if timeout $(RUN_TIMEOUT) $(BUILD)/$*/sim +verilator+rand+reset+2 $$args > $$log 2>&1 \
	     && grep -q '^TEST PASSED' $$log && ! grep -q 'TEST FAILED' $$log; then \
	    echo "PASS $* $$args" >> $(BUILD)/$*/results.txt; \
	  else \
	    echo "FAIL $* $$args (log $$log)" >> $(BUILD)/$*/results.txt; bad=1; tail -n 20 $$log; \
	  fi; \
	done < $$runs; \
	test $$n -gt 0 || { echo "FAIL $* empty run list" >> $(BUILD)/$*/results.txt; bad=1; }; \
	cat $(BUILD)/$*/results.txt; \
	grep -h '^TARGET' $(BUILD)/$*/run*.log 2>/dev/null | sort -u || true; \
	exit $$bad

# ---------------------------------------------------------------------------
# elab: Yosys reads the whole design; no latch, loop, undriven or multi-driven
# ---------------------------------------------------------------------------
ELAB_SCRIPT := read_slang -DSYNTHESIS -f $(RTL_F) --top $(TOP); \
  hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  check -assert -noinit; stat
# The redundancy the upset policy relies on must survive synthesis: three
# output-port copies, three reset synchronizer chains, two fault flops, two
# switch copies and one PC, bank and register file per machine (merged
# duplicates would be a single point).
keep_count = select -assert-count $(2) w:$(1) %ci1 t:$$_DFF* %i;
REDUNDANCY_SCRIPT := read_slang -DSYNTHESIS -f $(RTL_F) --top $(TOP); \
  synth -flatten -top $(TOP) -noabc; \
  $(call keep_count,u_out.copy_q,384) $(call keep_count,u_rst_sync.sync_q,6) \
  $(call keep_count,u_fault.fault_a_q,1) $(call keep_count,u_fault.fault_b_q,1) \
  $(call keep_count,u_switch_a.status_q,14) $(call keep_count,u_switch_b.status_q,14) \
  $(call keep_count,u_pipe.pc_q,6) $(call keep_count,u_shadow.pc_q,6) \
  $(call keep_count,u_pipe.bank_q,1) $(call keep_count,u_shadow.bank_q,1) \
  $(call keep_count,u_pipe.u_rf.mem_q,384) $(call keep_count,u_shadow.u_rf.mem_q,384)
elab:
	@mkdir -p $(BUILD)/elab
	@$(call record,elab,TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -p '$(ELAB_SCRIPT)')
	@echo "elab: $(TOP) elaborated; no latch, combinational loop, undriven or multiply driven net"
	@$(call record,elab-redundancy,TMPDIR=/tmp yosys -q -l $(BUILD)/elab/redundancy.log -p '$(REDUNDANCY_SCRIPT)')
	@echo "elab: redundant flops kept through generic synthesis (voted ports, fault pair, switch pair, both machines)"

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------------------
# formal: every formal/echo_check/*.sby must PASS; a name ending in _xfail
# must end in FAIL (the solver has to find the counterexample).
# ---------------------------------------------------------------------------
SBY_FILES := $(sort $(wildcard formal/echo_check/*.sby))
formal:
	@mkdir -p $(BUILD)/formal; : > $(BUILD)/formal/results.txt; bad=0; \
	test -n "$(SBY_FILES)" || { echo "FAIL formal: no .sby file"; exit 1; }; \
	for f in $(SBY_FILES); do \
	  name=$$(basename $$f .sby); dir=$(BUILD)/formal/$$name; rm -rf $$dir; \
	  TMPDIR=/tmp timeout 3600 sby -f -d $$dir $$f > $(BUILD)/formal/$$name.log 2>&1; \
	  status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/formal/$$name.log | tail -n 1); \
	  engine=$$(sed -n 's/.*summary: engine_[0-9]* (\(.*\)) returned.*/\1/p' $(BUILD)/formal/$$name.log | head -n 1); \
	  mode=$$(awk '/^mode/{print $$2}' $$f | head -n 1); depth=$$(awk '/^depth/{print $$2}' $$f | head -n 1); \
	  case $$name in *_xfail) want=FAIL;; *) want=PASS;; esac; \
	  if [ "$$status" = "$$want" ]; then verdict=PASS; else verdict=FAIL; bad=1; fi; \
	  printf '%s %-28s mode %-5s depth %-3s engine %-18s result %s (expected %s)\n' \
	    $$verdict $$name "$$mode" "$${depth:-none}" "$${engine:-none}" "$${status:-NONE}" $$want \
	    | tee -a $(BUILD)/formal/results.txt; \
	done; \
	awk '/^PASS/{p++} /^FAIL/{f++} END{printf "formal: %d passed, %d failed\n", p, f}' $(BUILD)/formal/results.txt; \
	exit $$bad
