# Structural CDC check of wdog (make elab): in a flattened Yosys synthesis
# with nets split to bits, every flop whose input cone holds a flop or an
# input port of the other clock domain must be a synchronizer's first stage
# (fed straight from a flop, read only by its second stage) or a listed
# handshake-enable register (an enable flop whose enable pin is its own
# channel's named synchronized enable); no output port may see a flop of the
# other domain. The specification lists the names: Architecture, Crossing
# rules and the CDC check. Anything else fails, and so does a netlist where
# a clock's flops, a first stage or a listed register cannot be found.
WDOG_CDC_F := rtl/wdog/wdog.f
# Names after splitnets: a ? stands for each bracket of stage_q[0], which a
# selection pattern would read as a character set.
wdog_cdc_first = w:$(1).stage_q?0?
wdog_cdc_second = w:$(1).stage_q?1?
# Flops driving a wire set, of one domain (Q is the only flop output port).
wdog_cdc_drivers = select -set $(1) $(2) %ci1:+[Q] @$(3) %i; select -assert-min 1 @$(1);
# The flops of a domain that a source set reaches through logic.
wdog_cdc_reach = select -set $(1) $(2) %co*:-[Q] @$(3) %i;
# A channel: its capture register (3), its enable net (4) and synchronizer
# (5), in the domain (1) opposite to (2). The register's flops all enable on
# that net; the net's cone holds the synchronizer's second stage and no
# first stage or flop of the other domain.
wdog_cdc_channel = $(call wdog_cdc_drivers,$(6)_cap,w:$(3)?*,$(1)) \
  select -assert-none @$(6)_cap t:$$_DFFE_* %d; \
  select -assert-none @$(6)_cap %ci1:+[E] @$(6)_cap %d w:$(4) %d; \
  select -set $(6)_en w:$(4) %ci*:-[D,E,R,C] @ff %i; \
  select -assert-none @$(6)_en @$(2) %i; select -assert-none @$(6)_en @first %i; \
  select -assert-min 1 @$(6)_en $(call wdog_cdc_second,$(5)) %ci1:+[Q] %i;
WDOG_CDC_SCRIPT := read_slang -DSYNTHESIS -f $(WDOG_CDC_F) --top wdog; \
  hierarchy -check -top wdog; synth -flatten -top wdog -noabc; splitnets; \
  select -set ff t:$$_*DFF*; select -assert-min 1 @ff; \
  select -set bus_ff w:clk_i %co1:+[C] @ff %i; select -assert-min 1 @bus_ff; \
  select -set wdg_ff w:wdg_clk_i %co1:+[C] @ff %i; select -assert-min 1 @wdg_ff; \
  select -assert-none @ff @bus_ff %d @wdg_ff %d; select -assert-none @bus_ff @wdg_ff %i; \
  $(call wdog_cdc_drivers,wdg_sync,$(call wdog_cdc_first,u_cmd_cdc.u_req_sync) \
    $(call wdog_cdc_first,u_snap_cdc.u_ack_sync) %u,wdg_ff) \
  $(call wdog_cdc_drivers,bus_sync,$(call wdog_cdc_first,u_snap_cdc.u_req_sync),bus_ff) \
  select -set first @wdg_sync @bus_sync %u; \
  $(call wdog_cdc_channel,wdg_ff,bus_ff,u_cmd_cdc.cmd_cap_q,u_cmd_cdc.arrive,u_cmd_cdc.u_req_sync,wdg) \
  $(call wdog_cdc_channel,bus_ff,wdg_ff,u_snap_cdc.mirror_q,u_snap_cdc.arrive,u_snap_cdc.u_req_sync,bus) \
  $(call wdog_cdc_reach,into_wdg,@bus_ff %co1:+[Q] w:reg_req_i %u,wdg_ff) \
  $(call wdog_cdc_reach,into_bus,@wdg_ff %co1:+[Q],bus_ff) \
  select -assert-min 1 @into_wdg; select -assert-min 1 @into_bus; \
  select -set bad_wdg @into_wdg @wdg_sync %d @wdg_cap %d; \
  select -set bad_bus @into_bus @bus_sync %d @bus_cap %d; \
  tee -o $(BUILD)/elab/wdog_cdc_bad.txt select -list @bad_wdg %co1:+[Q] @bad_wdg %d; \
  tee -a $(BUILD)/elab/wdog_cdc_bad.txt select -list @bad_bus %co1:+[Q] @bad_bus %d; \
  select -assert-none @bad_wdg; select -assert-none @bad_bus; \
  select -assert-none @wdg_sync @bus_ff %co1:+[Q] %co1 %d; \
  select -assert-none @bus_sync @wdg_ff %co1:+[Q] %co1 %d; \
  select -assert-none @first %co1:+[Q] %co1 t:* %i @first %d @ff %d; \
  select -assert-count 3 @first %co1:+[Q] %co1 t:* %i @first %d; \
  select -assert-none w:reg_rsp_o w:irq_o %u %ci*:-[D,E,R,C] @wdg_ff %i; \
  select -assert-none w:rst_req_o %ci*:-[D,E,R,C] @bus_ff %i; \
  tee -o $(BUILD)/elab/wdog_cdc_counts.txt select -count @bus_ff; \
  tee -a $(BUILD)/elab/wdog_cdc_counts.txt select -count @wdg_ff; \
  tee -a $(BUILD)/elab/wdog_cdc_counts.txt select -count @into_wdg; \
  tee -a $(BUILD)/elab/wdog_cdc_counts.txt select -count @into_bus

.PHONY: elab-wdog-cdc
elab: elab-wdog-cdc

elab-wdog-cdc:
	@mkdir -p $(BUILD)/elab; rm -f $(BUILD)/elab/wdog_cdc_counts.txt $(BUILD)/elab/wdog_cdc_bad.txt
	@$(call record,elab-wdog-cdc,TMPDIR=/tmp yosys -q -l $(BUILD)/elab/wdog_cdc.log -p '$(WDOG_CDC_SCRIPT)' > /dev/null || \
	  { grep -h 'ERROR' $(BUILD)/elab/wdog_cdc.log; test -s $(BUILD)/elab/wdog_cdc_bad.txt && \
	  sed 's/^/elab-wdog-cdc: crossing not allowed into /' $(BUILD)/elab/wdog_cdc_bad.txt; false; })
	@set -- $$(awk '{print $$1}' $(BUILD)/elab/wdog_cdc_counts.txt); \
	echo "elab: wdog CDC check: $$1 bus and $$2 watchdog flops; $$3 watchdog and $$4 bus flops see the other domain, all synchronizer first stages or handshake-enable registers"

# make coverage: the package and the top level (wiring and the reset merge
# only) have no point Verilator counts.
COV_NO_POINTS_wdog := rtl/wdog/wdog_pkg.sv rtl/wdog/wdog.sv

# The redundancy the watchdog's upset policy relies on must survive
# synthesis: the counter and its inverted twin, and the enable held twice.
WDOG_REDUNDANCY_SCRIPT := read_slang -DSYNTHESIS -f $(WDOG_CDC_F) --top wdog; \
  synth -flatten -top wdog -noabc; \
  $(call keep_count,u_core.u_counter.cnt_q,24) $(call keep_count,u_core.u_counter.cnt_inv_q,24) \
  $(call keep_count,u_core.en_q,1) $(call keep_count,u_core.en_n_q,1)

.PHONY: elab-redundancy-wdog
elab: elab-redundancy-wdog

elab-redundancy-wdog:
	@mkdir -p $(BUILD)/elab
	@$(call record,elab-redundancy-wdog,TMPDIR=/tmp yosys -q -l $(BUILD)/elab/redundancy_wdog.log -p '$(WDOG_REDUNDANCY_SCRIPT)')
	@echo "elab: wdog's counter pair and enable pair kept through generic synthesis"
