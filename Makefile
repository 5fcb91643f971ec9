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

lint-verilator:
	verilator --lint-only -Wall rtl/echo_check/lint.vlt -f $(RTL_F) --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -Weverything -Werror -f $(RTL_F)

lint-format:
	verible-verilog-format --verify $(SV_FILES)

# ---------------------------------------------------------------------------
# test: every bench, every run of its run list
# ---------------------------------------------------------------------------
test: $(addprefix test-,$(BENCHES))
	@cat $(addprefix $(BUILD)/,$(addsuffix /results.txt,$(BENCHES))) > $(BUILD)/test_results.txt
	@awk '/^PASS/{p++} /^FAIL/{f++} END{printf "test: %d passed, %d failed\n", p, f; exit (f>0 || p==0)}' \
	  $(BUILD)/test_results.txt

$(BUILD)/%/sim: FORCE
	@mkdir -p $(BUILD)/$*
	verilator $(SIM_FLAGS) -f $(call bench_dir,$*)/tb.f --Mdir $(BUILD)/$*/obj -o ../sim \
	  > $(BUILD)/$*/build.log 2>&1 || { cat $(BUILD)/$*/build.log; exit 1; }

$(addprefix test-,$(BENCHES)): test-%: $(BUILD)/%/sim
	@runs=tests/cases/$*.runs; : > $(BUILD)/$*/results.txt; \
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
	grep -E '^(PASS|FAIL)' $(BUILD)/$*/results.txt; \
	grep -h '^TARGET' $(BUILD)/$*/run*.log 2>/dev/null | sort -u || true; \
	exit $$bad

FORCE:

# ---------------------------------------------------------------------------
# elab: Yosys reads the whole design; no latch, loop, undriven or multi-driven
# ---------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -p 'read_slang -DSYNTHESIS -f $(RTL_F) --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
	  check -assert -noinit; stat'
	@echo "elab: $(TOP) elaborated, no latch, loop, undriven or multiply driven net"

clean:
	rm -rf $(BUILD)
