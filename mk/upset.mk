# Upset campaign of echo_check (bench echo_check_upset): the flop list it
# draws from is made at build time from a flattened Yosys synthesis, every
# flop bit by RTL name and bit, and sits next to the bench's simulator.
UPSET_DIR := $(BUILD)/echo_check_upset
UPSET_FLOPS := $(UPSET_DIR)/flops.txt
UPSET_SCRIPT := read_slang -DSYNTHESIS -f $(RTL_F) --top $(TOP); \
  hierarchy -check -top $(TOP); proc; flatten; opt_clean; write_json $(UPSET_DIR)/flops.json

$(UPSET_FLOPS): $(RTL_F) $(shell cat $(RTL_F) 2> /dev/null) tests/common/cmn_upset_flop_list.py
	@mkdir -p $(UPSET_DIR)
	@{ TMPDIR=/tmp yosys -q -l $(UPSET_DIR)/flops.log -p '$(UPSET_SCRIPT)' > /dev/null \
	  && python3 tests/common/cmn_upset_flop_list.py $(UPSET_DIR)/flops.json $(TOP) $@; } \
	  || { rm -f $@; echo "FAIL echo_check_upset flop list (log $(UPSET_DIR)/flops.log)" \
	  | tee $(UPSET_DIR)/results.txt; exit 1; }

test-echo_check_upset: $(UPSET_FLOPS)
# The flop list is made before the benches start, so that the campaign (the
# longest bench) is not left to the end of make test's queue.
test: $(UPSET_FLOPS)
