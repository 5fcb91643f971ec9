# Upset campaign of brake (bench brake_upset): the flop list it draws from
# is made at build time from a flattened Yosys synthesis of rtl/brake, every
# flop bit by RTL name and bit, and sits next to the bench's simulator.
BRAKE_F := $(call block_f,brake)
BRAKE_UPSET_DIR := $(BUILD)/brake_upset
BRAKE_UPSET_FLOPS := $(BRAKE_UPSET_DIR)/flops.txt
BRAKE_UPSET_SCRIPT := read_slang -DSYNTHESIS -f $(BRAKE_F) --top brake; \
  hierarchy -check -top brake; proc; flatten; opt_clean; write_json $(BRAKE_UPSET_DIR)/flops.json

$(BRAKE_UPSET_FLOPS): $(BRAKE_F) $(shell cat $(BRAKE_F) 2> /dev/null) tests/common/cmn_upset_flop_list.py
	@mkdir -p $(BRAKE_UPSET_DIR)
	@{ TMPDIR=/tmp yosys -q -l $(BRAKE_UPSET_DIR)/flops.log -p '$(BRAKE_UPSET_SCRIPT)' > /dev/null \
	  && python3 tests/common/cmn_upset_flop_list.py $(BRAKE_UPSET_DIR)/flops.json brake $@; } \
	  || { rm -f $@; echo "FAIL brake_upset flop list (log $(BRAKE_UPSET_DIR)/flops.log)" \
	  | tee $(BRAKE_UPSET_DIR)/results.txt; exit 1; }

test-brake_upset: $(BRAKE_UPSET_FLOPS)
# Made before the benches start, as echo_check's (mk/upset.mk).
test: $(BRAKE_UPSET_FLOPS)
