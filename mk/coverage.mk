# coverage: Verilator line and branch coverage of rtl/echo_check over every
# echo_check unit bench and the top bench (each on its whole run list), and
# the top bench's covergroups, merged with verilator_coverage. Fails below
# COV_MIN_PCT on lines or branches of any figure, on a missing figure, on an
# unhit bin or on a failed run. Exclusions: tests/echo_check/coverage.vlt.
COV_DIR := $(BUILD)/coverage
COV_MIN_PCT ?= 90
COV_EXCLUDE := tests/echo_check/coverage.vlt
COV_RTL := $(filter rtl/echo_check/%.sv,$(shell cat $(RTL_F)))
COV_BENCHES := $(foreach d,$(filter tests/echo_check/unit/% tests/echo_check/top,$(BENCH_DIRS)),$(call bench_name,$(d)))
COV_FLAGS := $(SIM_FLAGS) --coverage-line --coverage-user $(COV_EXCLUDE)
# ec_pkg has nothing Verilator counts (types, constants, one-expression
# helpers): it has no row; any other file without one fails.
COV_NO_POINTS := rtl/echo_check/ec_pkg.sv

.PHONY: coverage coverage-exclusions $(addprefix coverage-,$(COV_BENCHES))

# Each run writes its own data file: the run list is copied with the file
# name appended to each run line.
$(addprefix coverage-,$(COV_BENCHES)): coverage-%:
	@mkdir -p $(COV_DIR)/$*; rm -f $(COV_DIR)/$*/run*; : > $(COV_DIR)/$*/results.txt
	@verilator $(COV_FLAGS) -f $(BENCH_DIR_$*)/tb.f --Mdir $(COV_DIR)/$*/obj -o ../sim \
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
# assertion section (ifndef SYNTHESIS to endif) or a case's default arm;
# and every assertion section of the file list must have one.
COV_CHECK_AWK = \
  /^coverage_off/ { f = $$0; sub(/.*-file "\*\//, "", f); sub(/".*/, "", f); \
    r = $$0; sub(/.*-lines /, "", r); split(r, ends, "-"); path = "rtl/echo_check/" f; \
    n = 0; first = ""; last = ""; \
    while ((getline line < path) > 0) { n++; if (n == ends[1]) first = line; if (n == ends[2]) last = line } \
    close(path); \
    if (!((first ~ /^`ifndef SYNTHESIS/ && last ~ /^`endif/) || (first ~ /^ *default: begin$$/ && last ~ /^ *end$$/))) { \
      printf "FAIL coverage: exclusion %s lines %s is no longer an assertion section or a default arm\n", f, r; \
      bad = 1 } } \
  END { exit bad }

# Line and branch figures per RTL file and in total come from lcov on
# verilator_coverage's info file (a branch is an if, else, case arm or ?:
# arm, counted per instance). The check fails below COV_MIN_PCT, and on a
# file of the file list without a row, other than COV_NO_POINTS.
LCOV := lcov --rc branch_coverage=1
COV_CHECK_LIST_AWK = \
  FNR == 1 { file_idx++ } \
  file_idx == 1 { want[$$0] = 1; next } \
  file_idx == 2 { nopoints[$$0] = 1; next } \
  /\|/ { split($$0, col, "|"); name = col[1]; gsub(/ /, "", name); \
    if (!(("rtl/echo_check/" name) in want)) next; seen["rtl/echo_check/" name] = 1; \
    split(col[2], lines, " "); split(col[4], branches, " "); \
    if (lines[1] != "-" && lines[1] + 0 < min) { printf "FAIL coverage: %s lines %s\n", name, lines[1]; bad = 1 } \
    if (branches[1] != "-" && branches[1] + 0 < min) { printf "FAIL coverage: %s branches %s\n", name, branches[1]; bad = 1 } } \
  END { for (f in want) if (!(f in seen) && !(f in nopoints)) { printf "FAIL coverage: %s has no figure\n", f; bad = 1 } \
    exit bad }
COV_CHECK_TOTAL_AWK = \
  /^ *lines\.*:/ { lines = $$2 + 0; lt = $$0; sub(/.*: */, "", lt); nl++ } \
  /^ *branches\.*:/ { branches = $$2 + 0; bt = $$0; sub(/.*: */, "", bt); nb++ } \
  END { if (!nl || !nb || lines < min || branches < min) { print "FAIL coverage: total below " min "% or missing"; exit 1 } \
    printf "TARGET echo_check coverage: lines %s, branches %s of rtl/echo_check, required >= %d%% (make coverage)\n", lt, bt, min }
# Covergroup bins of the top bench, from the merged data file: each bin
# with its count; none at all, or one at zero, fails.
COV_BINS_AWK = \
  /t.covergroup/ { h = $$0; sub(/.*\001h\002/, "", h); sub(/\047.*/, "", h); n = $$NF + 0; bins++; \
    if (n == 0) unhit++; printf "coverage: bin %-62s %d%s\n", h, n, n ? "" : "  UNHIT" } \
  END { printf "TARGET echo_check covergroup bins: %d of %d hit (make coverage)\n", bins - unhit, bins; \
    exit (!bins || unhit) }

# The exclusion check on its own, quick after an RTL edit.
coverage-exclusions:
	@awk '$(COV_CHECK_AWK)' $(COV_EXCLUDE) || { echo "FAIL coverage: $(COV_EXCLUDE) out of date"; exit 1; }
	@for f in $(COV_RTL); do \
	  for n in $$(grep -n '^`ifndef SYNTHESIS' $$f | cut -d: -f1); do \
	    grep -q "^coverage_off -file \"\*/$$(basename $$f)\" -lines $$n-" $(COV_EXCLUDE) || \
	      { echo "FAIL coverage: $$f line $$n: assertion section not excluded in $(COV_EXCLUDE)"; exit 1; }; \
	  done; \
	done
	@echo "coverage: every exclusion in $(COV_EXCLUDE) still matches its reason, every assertion section is excluded"

coverage: coverage-exclusions
	@rm -rf $(COV_DIR); mkdir -p $(COV_DIR); start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $$(( ($(JOBS) + 1) / 2 )) --output-sync=target \
	  $(addprefix coverage-,$(COV_BENCHES)); status=$$?; \
	cat $(addprefix $(COV_DIR)/,$(addsuffix /results.txt,$(COV_BENCHES))) > $(COV_DIR)/results.txt 2> /dev/null; \
	awk '/^PASS/{p++} /^FAIL/{f++} END{printf "coverage runs: %d passed, %d failed\n", p, f}' $(COV_DIR)/results.txt; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/*/run*.dat > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "FAIL coverage: merge"; exit 1; }; \
	verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat >> $(COV_DIR)/merge.log 2>&1 \
	  && $(LCOV) --quiet --extract $(COV_DIR)/merged.info '*rtl/echo_check/*' -o $(COV_DIR)/rtl.info >> $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "FAIL coverage: info file"; exit 1; }; \
	printf '%s\n' $(COV_RTL) > $(COV_DIR)/rtl_files.txt; printf '%s\n' $(COV_NO_POINTS) > $(COV_DIR)/no_points.txt; \
	$(LCOV) --list $(COV_DIR)/rtl.info 2>&1 | tee $(COV_DIR)/list.txt; \
	$(LCOV) --summary $(COV_DIR)/rtl.info 2>&1 | tee $(COV_DIR)/summary.txt; \
	bad=0; \
	awk -v min=$(COV_MIN_PCT) '$(COV_CHECK_LIST_AWK)' $(COV_DIR)/rtl_files.txt $(COV_DIR)/no_points.txt $(COV_DIR)/list.txt || bad=1; \
	awk -v min=$(COV_MIN_PCT) '$(COV_CHECK_TOTAL_AWK)' $(COV_DIR)/summary.txt || bad=1; \
	awk '$(COV_BINS_AWK)' $(COV_DIR)/merged.dat || bad=1; \
	echo "coverage: wall time $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 -a $$bad -eq 0 || { echo "FAIL coverage"; exit 1; }
