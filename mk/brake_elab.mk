# Redundancy of brake (make elab): each channel's twin flops must survive a
# generic synthesis, so that no flop is shared by the two channels' paths
# from command to switch. Per channel: both command synchronizers and
# filters, the discrepancy counter, the sequencer's state, pull-in counter
# and switch, the readback age and the test-pulse timer; the two fault
# latches and both timing-register copies. A merge leaves fewer flops than
# counted here and fails (the specification's Independence section).
BRAKE_ELAB_F := $(call block_f,brake)
# Both channels' twins: (1) the name below g_ch[ch]., (2) its flop bits; a
# ? stands for each generate bracket, which a selection reads as a set.
brake_twin = $(call keep_count,g_ch?0?.$(1),$(2)) $(call keep_count,g_ch?1?.$(1),$(2))
BRAKE_REDUNDANCY_SCRIPT := read_slang -DSYNTHESIS -f $(BRAKE_ELAB_F) --top brake; \
  synth -flatten -top brake -noabc; \
  $(call brake_twin,u_cmd_in.g_sync?0?.u_sync.stage_q,2) \
  $(call brake_twin,u_cmd_in.g_sync?1?.u_sync.stage_q,2) \
  $(call brake_twin,u_cmd_in.g_filter?0?.u_filter.level_q,1) \
  $(call brake_twin,u_cmd_in.g_filter?1?.u_filter.level_q,1) \
  $(call brake_twin,u_cmd_in.dcnt_q,28) \
  $(call brake_twin,u_seq.state_q,2) $(call brake_twin,u_seq.pcnt_q,28) \
  $(call brake_twin,u_seq.sw_q,1) $(call brake_twin,u_readback.age_q,28) \
  $(call brake_twin,u_tpulse.tcnt_q,28) \
  $(call keep_count,u_fault.latch_q,2) $(call keep_count,u_regs.timing_q,324)

.PHONY: elab-redundancy-brake
elab: elab-redundancy-brake

elab-redundancy-brake:
	@mkdir -p $(BUILD)/elab
	@$(call record,elab-redundancy-brake,TMPDIR=/tmp yosys -q -l $(BUILD)/elab/redundancy-brake.log \
	  -p '$(BRAKE_REDUNDANCY_SCRIPT)')
	@echo "elab: brake's per-channel twin flops kept through generic synthesis"
