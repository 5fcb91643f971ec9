# coverage: Verilator line and branch coverage of each block's RTL over its
# own unit benches and top benches (tests/<block>/unit/*, top, top_*), each
# on its whole run list, and the covergroups of its top benches, merged per
# block with verilator_coverage. echo_check, qei and pwm always take part
# (a missing file fails them), any other block once it has its exclusions,
# tests/<block>/coverage.vlt. Bins allowed to stay unhit, each with its
# reason: tests/<block>/coverage_unhit.txt (optional).
# A block fails below COV_MIN_PCT on lines or branches of any file or of its
# total, on a missing figure, on an unhit bin that is not allowed or on a
# failed run. make coverage-<block> does one block; make coverage all.
COV_DIR := $(BUILD)/coverage
COV_MIN_PCT ?= 90
COV_REQUIRED := echo_check qei pwm
COV_BLOCKS := $(sort $(filter $(COV_REQUIRED),$(BLOCKS)) \
  $(foreach b,$(BLOCKS),$(if $(wildcard tests/$(b)/coverage.vlt),$(b))))
cov_exclude = tests/$(1)/coverage.vlt
cov_unhit = tests/$(1)/coverage_unhit.txt
# Per block: its RTL files (from its file list) and its benches, top benches
# first (the longest runs start first); a block's make fragment may set
# COV_BENCHES_<block> to fewer of them (read at recipe time).
$(foreach b,$(COV_BLOCKS),$(eval COV_RTL_$(b) := $(filter rtl/$(b)/%.sv,$(shell cat $(call block_f,$(b))))))
$(foreach b,$(COV_BLOCKS),$(eval COV_BENCHES_$(b) := \
  $(foreach d,$(filter tests/$(b)/top tests/$(b)/top_%,$(BENCH_DIRS)) $(filter tests/$(b)/unit/%,$(BENCH_DIRS)),$(call bench_name,$(d)))))
# A file with nothing Verilator counts (types, constants, one-expression
# helpers) has no row; by default a block's packages, and any other file
# without one fails. A block's make fragment may set COV_NO_POINTS_<block>.
$(foreach b,$(COV_BLOCKS),$(eval COV_NO_POINTS_$(b) ?= $$(filter %_pkg.sv,$$(COV_RTL_$(b)))))
COV_BENCHES := $(foreach b,$(COV_BLOCKS),$(COV_BENCHES_$(b)))
bench_block = $(word 2,$(subst /, ,$(BENCH_DIR_$(1))))
cov_flags = $(SIM_FLAGS) --coverage-line --coverage-user $(call cov_exclude,$(1))

.PHONY: coverage coverage-exclusions $(addprefix coverage-,$(COV_BENCHES)) \
        $(addprefix coverage-,$(COV_BLOCKS)) $(addprefix coverage-exclusions-,$(COV_BLOCKS)) \
        $(addprefix coverage-report-,$(COV_BLOCKS))

# Each run writes its own data file: the run list is copied with the file
# name appended to each run line.
$(addprefix coverage-,$(COV_BENCHES)): coverage-%:
	@mkdir -p $(COV_DIR)/$*; rm -f $(COV_DIR)/$*/run*; : > $(COV_DIR)/$*/results.txt
	@verilator $(call cov_flags,$(call bench_block,$*)) -f $(BENCH_DIR_$*)/tb.f --Mdir $(COV_DIR)/$*/obj -o ../sim \
	  > $(COV_DIR)/$*/build.log 2>&1 || { tail -n 40 $(COV_DIR)/$*/build.log; \
	  echo "FAIL $* coverage build (log $(COV_DIR)/$*/build.log)" | tee $(COV_DIR)/$*/results.txt; exit 1; }
	@awk -v dir=$(COV_DIR)/$* '/^[[:space:]]*(#|$$)/{next} {n++; print $$0 " +verilator+coverage+file+" dir "/run" n ".dat"}' \
	  tests/cases/$*.runs > $(COV_DIR)/$*/coverage.runs
	@tests/tools/run_bench $* $(COV_DIR)/$*/sim $(COV_DIR)/$*/coverage.runs $(COV_DIR)/$* > /dev/null || \
	  { cat $(COV_DIR)/$*/results.txt; exit 1; }
	@for f in $$(awk '{n++} END{for (i = 1; i <= n; i++) print "run" i ".dat"}' $(COV_DIR)/$*/coverage.runs); do \
	  test -s $(COV_DIR)/$*/$$f || { echo "FAIL $* no coverage data $$f" | tee -a $(COV_DIR)/$*/results.txt; exit 1; }; \
	done

# Every exclusion must still start and end where its reason says: an
# assertion section (ifndef SYNTHESIS to endif) or a case's default arm
# (default: begin to end, or one line default: <statement>;); and every
# assertion section of the block's file list must have one.
COV_CHECK_AWK = \
  /^coverage_off/ { f = $$0; sub(/.*-file "\*\//, "", f); sub(/".*/, "", f); \
    r = $$0; sub(/.*-lines /, "", r); split(r, ends, "-"); path = dir f; \
    n = 0; first = ""; last = ""; \
    while ((getline line < path) > 0) { n++; if (n == ends[1]) first = line; if (n == ends[2]) last = line } \
    close(path); \
    if (!((first ~ /^`ifndef SYNTHESIS/ && last ~ /^`endif/) || (first ~ /^ *default: begin$$/ && last ~ /^ *end$$/) || \
          (ends[1] == ends[2] && first ~ /^ *default:.*;$$/))) { \
      printf "FAIL coverage: exclusion %s lines %s is no longer an assertion section or a default arm\n", f, r; \
      bad = 1 } } \
  END { exit bad }

# Line and branch figures per RTL file and in total come from lcov on
# verilator_coverage's info file (a branch is an if, else, case arm or ?:
# arm, counted per instance). The check fails below COV_MIN_PCT, and on a
# file of the file list without a row, other than the block's no-points
# files.
LCOV := lcov --rc branch_coverage=1
COV_CHECK_LIST_AWK = \
  FNR == 1 { file_idx++ } \
  file_idx == 1 { want[$$0] = 1; next } \
  file_idx == 2 { nopoints[$$0] = 1; next } \
  /\|/ { split($$0, col, "|"); name = col[1]; gsub(/ /, "", name); \
    if (!((dir name) in want)) next; seen[dir name] = 1; \
    split(col[2], lines, " "); split(col[4], branches, " "); \
    if (lines[1] != "-" && lines[1] + 0 < min) { printf "FAIL coverage: %s lines %s\n", name, lines[1]; bad = 1 } \
    if (branches[1] != "-" && branches[1] + 0 < min) { printf "FAIL coverage: %s branches %s\n", name, branches[1]; bad = 1 } } \
  END { for (f in want) if (!(f in seen) && !(f in nopoints)) { printf "FAIL coverage: %s has no figure\n", f; bad = 1 } \
    exit bad }
COV_CHECK_TOTAL_AWK = \
  /^ *lines\.*:/ { lines = $$2 + 0; lt = $$0; sub(/.*: */, "", lt); nl++ } \
  /^ *branches\.*:/ { branches = $$2 + 0; bt = $$0; sub(/.*: */, "", bt); nb++ } \
  END { if (!nl || !nb || lines < min || branches < min) { print "FAIL coverage: total below " min "% or missing"; exit 1 } \
    printf "TARGET %s coverage: lines %s, branches %s of rtl/%s, required >= %d%% (make coverage)\n", block, lt, bt, block, min }
# Covergroup bins of the block's top benches, from its merged data file:
# each bin with its count. None at all fails, and so does a bin at zero
# unless the allowed-unhit list names it with a reason; a listed bin that
# was hit or does not exist fails too (the list must stay true).
COV_BINS_AWK = \
  FILENAME == ARGV[1] { if ($$0 ~ /^[[:space:]]*(\#|$$)/) next; reason = $$0; \
    sub(/^[[:space:]]*[^[:space:]]+[[:space:]]*/, "", reason); \
    if (reason == "") { printf "FAIL coverage: allowed-unhit bin %s has no reason\n", $$1; bad = 1 } \
    allowed[$$1] = reason; next } \
  /t.covergroup/ { h = $$0; sub(/.*\001h\002/, "", h); sub(/\047.*/, "", h); n = $$NF + 0; bins++; found[h] = 1; \
    if (n == 0 && (h in allowed)) { waived++; printf "coverage: bin %-62s 0  UNHIT, allowed: %s\n", h, allowed[h]; next } \
    if (n == 0) unhit++; \
    if (n > 0 && (h in allowed)) { printf "FAIL coverage: bin %s is listed as allowed unhit but was hit %d times\n", h, n; bad = 1 } \
    printf "coverage: bin %-62s %d%s\n", h, n, n ? "" : "  UNHIT" } \
  END { for (a in allowed) if (!(a in found)) { printf "FAIL coverage: allowed-unhit bin %s does not exist\n", a; bad = 1 } \
    printf "TARGET %s covergroup bins: %d of %d hit%s (make coverage)\n", block, bins - unhit - waived, bins, \
      waived ? sprintf(", %d allowed unhit with reasons", waived) : ""; \
    exit (!bins || unhit || bad) }

# The exclusion check on its own, quick after an RTL edit.
coverage-exclusions: $(addprefix coverage-exclusions-,$(COV_BLOCKS))

$(addprefix coverage-exclusions-,$(COV_BLOCKS)): coverage-exclusions-%:
	@test -f $(call cov_exclude,$*) || { echo "FAIL coverage: $* has no exclusion file $(call cov_exclude,$*)"; exit 1; }
	@awk -v dir=rtl/$*/ '$(COV_CHECK_AWK)' $(call cov_exclude,$*) || { echo "FAIL coverage: $(call cov_exclude,$*) out of date"; exit 1; }
	@for f in $(COV_RTL_$*); do \
	  for n in $$(grep -n '^`ifndef SYNTHESIS' $$f | cut -d: -f1); do \
	    grep -q "^coverage_off -file \"\*/$$(basename $$f)\" -lines $$n-" $(call cov_exclude,$*) || \
	      { echo "FAIL coverage: $$f line $$n: assertion section not excluded in $(call cov_exclude,$*)"; exit 1; }; \
	  done; \
	done
	@echo "coverage: every exclusion in $(call cov_exclude,$*) still matches its reason, every assertion section is excluded"

# Figures and checks of one block from its benches' data (no run): merged
# data, info file, lcov list and summary, bins.
$(addprefix coverage-report-,$(COV_BLOCKS)): coverage-report-%: coverage-exclusions-%
	@out=$(COV_DIR)/block_$*; rm -rf $$out; mkdir -p $$out; bad=0; \
	for b in $(COV_BENCHES_$*); do cat $(COV_DIR)/$$b/results.txt 2> /dev/null || echo "FAIL $$b no coverage results"; \
	done > $$out/results.txt; \
	awk -v block=$* '/^PASS/{p++} /^FAIL/{f++} END{printf "coverage runs of %s: %d passed, %d failed\n", block, p, f; exit (f > 0 || p == 0)}' \
	  $$out/results.txt || { bad=1; grep '^FAIL' $$out/results.txt; }; \
	verilator_coverage --write $$out/merged.dat $(foreach b,$(COV_BENCHES_$*),$(COV_DIR)/$(b)/run*.dat) > $$out/merge.log 2>&1 \
	  && verilator_coverage --write-info $$out/merged.info $$out/merged.dat >> $$out/merge.log 2>&1 \
	  && $(LCOV) --quiet --extract $$out/merged.info '*rtl/$*/*' -o $$out/rtl.info >> $$out/merge.log 2>&1 \
	  || { cat $$out/merge.log; echo "FAIL coverage: $* merge or info file"; exit 1; }; \
	printf '%s\n' $(COV_RTL_$*) > $$out/rtl_files.txt; printf '%s\n' $(COV_NO_POINTS_$*) > $$out/no_points.txt; \
	$(LCOV) --list $$out/rtl.info 2>&1 | tee $$out/list.txt; \
	$(LCOV) --summary $$out/rtl.info 2>&1 | tee $$out/summary.txt; \
	awk -v min=$(COV_MIN_PCT) -v dir=rtl/$*/ '$(COV_CHECK_LIST_AWK)' $$out/rtl_files.txt $$out/no_points.txt $$out/list.txt || bad=1; \
	awk -v min=$(COV_MIN_PCT) -v block=$* '$(COV_CHECK_TOTAL_AWK)' $$out/summary.txt || bad=1; \
	awk -v block=$* '$(COV_BINS_AWK)' $(or $(wildcard $(call cov_unhit,$*)),/dev/null) $$out/merged.dat || bad=1; \
	test $$bad -eq 0 || { echo "FAIL coverage of $*"; exit 1; }

# PASS or FAIL coverage-<block> in check_results.txt.
cov_record = if $(MAKE) --no-print-directory coverage-report-$(1); then echo "PASS coverage-$(1)" >> $(BUILD)/check_results.txt; \
  else echo "FAIL coverage-$(1)" >> $(BUILD)/check_results.txt; false; fi

# The top benches (the longest runs) start first.
cov_long_first = $(filter $(LONG_BENCHES),$(1)) $(filter-out $(LONG_BENCHES),$(1))

# One block: its exclusions, its benches side by side, its figures.
$(addprefix coverage-,$(COV_BLOCKS)): coverage-%: coverage-exclusions-%
	@start=$$(date +%s); rm -rf $(addprefix $(COV_DIR)/,$(COV_BENCHES_$*)); mkdir -p $(COV_DIR); \
	$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target \
	  $(addprefix coverage-,$(call cov_long_first,$(COV_BENCHES_$*))); \
	$(call cov_record,$*); status=$$?; \
	echo "coverage: $* wall time $$(( $$(date +%s) - start )) s"; exit $$status

# Every block: the benches of all blocks in one pool, then each block's
# figures; fails if any block fails.
coverage:
	@start=$$(date +%s); rm -rf $(COV_DIR); mkdir -p $(COV_DIR); bad=0; \
	$(MAKE) --no-print-directory -k -j $(JOBS) --output-sync=target \
	  $(addprefix coverage-,$(call cov_long_first,$(foreach b,$(COV_BLOCKS),$(COV_BENCHES_$(b))))); \
	for b in $(COV_BLOCKS); do $(call cov_record,$$b) || bad=1; done; \
	echo "coverage: $(COV_BLOCKS) wall time $$(( $$(date +%s) - start )) s"; \
	test $$bad -eq 0 || { echo "FAIL coverage"; exit 1; }
