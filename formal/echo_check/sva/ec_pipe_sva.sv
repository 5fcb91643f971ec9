// Concurrent assertions of ec_pipe, bound into every instance: the pipeline
// properties of the proof harness (slot PCs, virtual PC, branch resolution,
// bubbles, drain, retire slot, per-level and in-operand invariants) and the
// environment rules they rest on, checked on every cycle of a simulation.
module ec_pipe_sva (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               fetch_stop_i,
    input logic               load_i,
    input logic               clear_i,
    input ec_pkg::instr_t     imem_data_i,
    input ec_pkg::in_vec_t    in_sample_i,
    input ec_pkg::retire_t    retire_i,
    input ec_pkg::pc_t        vpc_i,
    input ec_pkg::pc_t        pc_i,
    input ec_pkg::pipe_slot_t p3_i,
    input ec_pkg::pipe_slot_t p2_i,
    input ec_pkg::pipe_slot_t rt_i,
    input logic               br_taken_i,
    input ec_pkg::pc_t        br_target_i,
    input ec_pkg::rf_vec_t    rf_i
);

  // Set by a bench, through a hierarchical reference, while it injects an
  // upset into the pipeline (a forced flop or register file entry) and until
  // the state is architectural again (a clearing switch or a reset). Every
  // property below is then off: an upset may break any of them. Nothing in
  // the design writes it.
  bit upset_expected = 1'b0;

  // ---------------------------------------------------------------------------
  // Ghost slots: the PC, the word and the input sample each slot saw in EX,
  // carried alongside P3, P2 and RT. Carrying the word, rather than reading
  // the store again, keeps the level invariants exact when a bench rewrites
  // a bank under a running program.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ec_pkg::pc_t    pc;
    ec_pkg::instr_t word;
    ec_pkg::data_t  in_sample;
  } ghost_slot_t;

  ghost_slot_t   ghost_ex;
  ghost_slot_t   ghost_p3_q;
  ghost_slot_t   ghost_p2_q;
  ghost_slot_t   ghost_rt_q;
  ec_pkg::addr_t ex_ra;
  logic          started_q;

  assign ex_ra              = ec_spec_pkg::spec_read_addr(imem_data_i);
  assign ghost_ex.pc        = pc_i;
  assign ghost_ex.word      = imem_data_i;
  assign ghost_ex.in_sample = in_sample_i[ec_spec_pkg::spec_input_index(ex_ra)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_p3_q <= '0;
      ghost_p2_q <= '0;
      ghost_rt_q <= '0;
    end else begin
      ghost_p3_q <= ghost_ex;
      ghost_p2_q <= ghost_p3_q;
      ghost_rt_q <= ghost_p2_q;
    end
  end

  // The engine has started at the edge that ends the first load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (load_i) begin
      started_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Values the properties compare against
  // ---------------------------------------------------------------------------
  ec_pkg::rf_vec_t         regs_rt;
  ec_pkg::rf_vec_t         regs_p2;
  ec_pkg::rf_vec_t         regs_p3;
  ec_spec_pkg::spec_step_t expect_rt;
  ec_spec_pkg::spec_step_t expect_p2;
  ec_spec_pkg::spec_step_t expect_p3;
  ec_pkg::pc_t             vpc_spec;
  ec_pkg::pc_t             next_retire_pc;
  logic                    rt_resolves_taken;
  logic                    rt_reads_input;
  logic                    p2_reads_input;
  logic                    p3_reads_input;

  // The reference's levels: RT reads the file, P2 the file updated by RT,
  // P3 the file updated by RT and then by P2.
  assign regs_rt = rf_i;
  assign regs_p2 = ec_spec_pkg::spec_write(regs_rt, rt_i.valid, rt_i.wa, rt_i.wd);
  assign regs_p3 = ec_spec_pkg::spec_write(regs_p2, p2_i.valid, p2_i.wa, p2_i.wd);
  assign expect_rt = ec_spec_pkg::spec_execute(ghost_rt_q.word, regs_rt, rt_i.in_operand);
  assign expect_p2 = ec_spec_pkg::spec_execute(ghost_p2_q.word, regs_p2, p2_i.in_operand);
  assign expect_p3 = ec_spec_pkg::spec_execute(ghost_p3_q.word, regs_p3, p3_i.in_operand);

  assign rt_reads_input = ec_spec_pkg::spec_is_input(ec_spec_pkg::spec_read_addr(ghost_rt_q.word));
  assign p2_reads_input = ec_spec_pkg::spec_is_input(ec_spec_pkg::spec_read_addr(ghost_p2_q.word));
  assign p3_reads_input = ec_spec_pkg::spec_is_input(ec_spec_pkg::spec_read_addr(ghost_p3_q.word));

  // Restated virtual PC, and the PC of the next instruction to retire.
  assign vpc_spec = ec_spec_pkg::spec_vpc(
      br_taken_i, br_target_i, pc_i, p3_i.valid, p2_i.valid, rt_i.valid
  );
  assign next_retire_pc = ec_spec_pkg::spec_next_retire_pc(
      br_taken_i,
      br_target_i,
      pc_i,
      p3_i.valid,
      ghost_p3_q.pc,
      p2_i.valid,
      ghost_p2_q.pc,
      rt_i.valid,
      ghost_rt_q.pc
  );

  // RT retires a zero result: BR holds it as taken in the next cycle.
  assign rt_resolves_taken = rt_i.valid && !br_taken_i && rt_i.zero;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || upset_expected);

  // ---------------------------------------------------------------------------
  // Environment rules of the proof harness; the benches keep them
  // ---------------------------------------------------------------------------
  // verilog_format: off
  m_halted_before_start :
  assume property (!started_q |-> fetch_stop_i)
  else $error("m_halted_before_start: fetch runs before the first load");

  // A load ends a drain: fetch stopped in this cycle and the four before.
  m_load_after_drain :
  assume property (load_i |-> fetch_stop_i && $past(fetch_stop_i, 1) && $past(fetch_stop_i, 2)
                   && $past(fetch_stop_i, 3) && $past(fetch_stop_i, 4))
  else $error("m_load_after_drain: load without four stopped cycles before it");

  m_clear_with_load :
  assume property (clear_i |-> load_i)
  else $error("m_clear_with_load: clear without a load");

  // ---------------------------------------------------------------------------
  // Slot PCs: each valid slot was fetched at pc minus the valid slots from P3
  // down to and including it
  // ---------------------------------------------------------------------------
  a_p3_pc :
  assert property (p3_i.valid |-> ghost_p3_q.pc == pc_i - 6'd1)
  else $error("a_p3_pc: P3 fetched at %0d, pc %0d", $sampled(ghost_p3_q.pc), $sampled(pc_i));

  a_p2_pc :
  assert property (p2_i.valid |-> ghost_p2_q.pc == pc_i - 6'd1 - ec_pkg::pc_t'(p3_i.valid))
  else $error("a_p2_pc: P2 fetched at %0d, pc %0d", $sampled(ghost_p2_q.pc), $sampled(pc_i));

  a_rt_pc :
  assert property (rt_i.valid |-> ghost_rt_q.pc == pc_i - 6'd1 - ec_pkg::pc_t'(p3_i.valid)
                                                   - ec_pkg::pc_t'(p2_i.valid))
  else $error("a_rt_pc: RT fetched at %0d, pc %0d", $sampled(ghost_rt_q.pc), $sampled(pc_i));

  // ec_vpc computes the restated function, and it is the next retire PC.
  a_vpc_function :
  assert property (vpc_i == vpc_spec)
  else $error("a_vpc_function: vpc %0d, restated function gives %0d", $sampled(vpc_i),
              $sampled(vpc_spec));

  a_vpc_next_retire :
  assert property (vpc_i == next_retire_pc)
  else $error("a_vpc_next_retire: vpc %0d, next instruction to retire is at %0d",
              $sampled(vpc_i), $sampled(next_retire_pc));

  // ---------------------------------------------------------------------------
  // BR holds the branch that RT resolved in the cycle before
  // ---------------------------------------------------------------------------
  a_br_taken :
  assert property (rt_resolves_taken |=> br_taken_i)
  else $error("a_br_taken: RT retired a zero result and BR is not taken");

  a_br_not_taken :
  assert property (!rt_resolves_taken |=> !br_taken_i)
  else $error("a_br_not_taken: BR taken without a zero result retired before");

  a_br_target :
  assert property (rt_resolves_taken |=> br_target_i == $past(rt_i.target))
  else $error("a_br_target: BR target %0d, RT target was %0d", $sampled(br_target_i),
              $past(rt_i.target));

  // ---------------------------------------------------------------------------
  // Bubble and squashed slots carry zero control fields
  // ---------------------------------------------------------------------------
  a_p3_bubble :
  assert property (!p3_i.valid |-> p3_i.wa == '0 && !p3_i.zero && p3_i.target == '0)
  else $error("a_p3_bubble: invalid P3 slot with control fields set");

  a_p2_bubble :
  assert property (!p2_i.valid |-> p2_i.wa == '0 && !p2_i.zero && p2_i.target == '0)
  else $error("a_p2_bubble: invalid P2 slot with control fields set");

  a_rt_bubble :
  assert property (!rt_i.valid |-> rt_i.wa == '0 && !rt_i.zero && rt_i.target == '0)
  else $error("a_rt_bubble: invalid RT slot with control fields set");

  // ---------------------------------------------------------------------------
  // The drain empties the pipe from the newest slot on; nothing is in flight
  // before the first start
  // ---------------------------------------------------------------------------
  a_drain_p3 :
  assert property (fetch_stop_i |=> !p3_i.valid)
  else $error("a_drain_p3: P3 valid after a stopped fetch");

  a_drain_p2 :
  assert property (fetch_stop_i [* 2] |=> !p2_i.valid)
  else $error("a_drain_p2: P2 valid after two stopped fetches");

  a_drain_rt :
  assert property (fetch_stop_i [* 3] |=> !rt_i.valid)
  else $error("a_drain_rt: RT valid after three stopped fetches");

  a_drain_br :
  assert property (fetch_stop_i [* 4] |=> !br_taken_i)
  else $error("a_drain_br: BR taken after four stopped fetches");

  a_empty_before_start :
  assert property (!started_q |-> !(p3_i.valid || p2_i.valid || rt_i.valid || br_taken_i))
  else $error("a_empty_before_start: a slot is in flight before the first load");

  // ---------------------------------------------------------------------------
  // The retire slot is RT unless BR squashes it
  // ---------------------------------------------------------------------------
  a_retire_valid :
  assert property (retire_i.valid == (rt_i.valid && !br_taken_i))
  else $error("a_retire_valid: retire valid %0b, RT valid %0b, BR taken %0b",
              $sampled(retire_i.valid), $sampled(rt_i.valid), $sampled(br_taken_i));

  a_retire_fields :
  assert property (retire_i.valid |-> retire_i.wa == rt_i.wa && retire_i.wd == rt_i.wd
                                      && retire_i.zero == rt_i.zero
                                      && retire_i.in_operand == rt_i.in_operand)
  else $error("a_retire_fields: retire slot fields differ from RT");

  // ---------------------------------------------------------------------------
  // Per-level invariants (the reference's sy-i-inv-1 to sy-i-inv-3): a valid
  // slot holds what the specification computes for its word from the
  // register file updated by the older slots
  // ---------------------------------------------------------------------------
  a_rt_level :
  assert property (rt_i.valid |-> rt_i.wa == expect_rt.wa && rt_i.wd == expect_rt.wd
                                  && rt_i.zero == expect_rt.zero
                                  && rt_i.target == expect_rt.target)
  else $error("a_rt_level: RT (pc %0d) wa %0d wd %h, specification wa %0d wd %h",
              $sampled(ghost_rt_q.pc), $sampled(rt_i.wa), $sampled(rt_i.wd),
              $sampled(expect_rt.wa), $sampled(expect_rt.wd));

  a_p2_level :
  assert property (p2_i.valid |-> p2_i.wa == expect_p2.wa && p2_i.wd == expect_p2.wd
                                  && p2_i.zero == expect_p2.zero
                                  && p2_i.target == expect_p2.target)
  else $error("a_p2_level: P2 (pc %0d) wa %0d wd %h, specification wa %0d wd %h",
              $sampled(ghost_p2_q.pc), $sampled(p2_i.wa), $sampled(p2_i.wd),
              $sampled(expect_p2.wa), $sampled(expect_p2.wd));

  a_p3_level :
  assert property (p3_i.valid |-> p3_i.wa == expect_p3.wa && p3_i.wd == expect_p3.wd
                                  && p3_i.zero == expect_p3.zero
                                  && p3_i.target == expect_p3.target)
  else $error("a_p3_level: P3 (pc %0d) wa %0d wd %h, specification wa %0d wd %h",
              $sampled(ghost_p3_q.pc), $sampled(p3_i.wa), $sampled(p3_i.wd),
              $sampled(expect_p3.wa), $sampled(expect_p3.wd));

  // An IN read carries the input sample it saw in EX.
  a_rt_in_operand :
  assert property (rt_i.valid && rt_reads_input |-> rt_i.in_operand == ghost_rt_q.in_sample)
  else $error("a_rt_in_operand: RT in-operand %h, sample seen in EX %h",
              $sampled(rt_i.in_operand), $sampled(ghost_rt_q.in_sample));

  a_p2_in_operand :
  assert property (p2_i.valid && p2_reads_input |-> p2_i.in_operand == ghost_p2_q.in_sample)
  else $error("a_p2_in_operand: P2 in-operand %h, sample seen in EX %h",
              $sampled(p2_i.in_operand), $sampled(ghost_p2_q.in_sample));

  a_p3_in_operand :
  assert property (p3_i.valid && p3_reads_input |-> p3_i.in_operand == ghost_p3_q.in_sample)
  else $error("a_p3_in_operand: P3 in-operand %h, sample seen in EX %h",
              $sampled(p3_i.in_operand), $sampled(ghost_p3_q.in_sample));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Evaluation counts: cycles in which a property's antecedent held, so a
  // reader can see the checks were not vacuous
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_RT_LEVEL = 0;
  localparam int unsigned COUNT_P2_LEVEL = 1;
  localparam int unsigned COUNT_P3_LEVEL = 2;
  localparam int unsigned COUNT_IN_OPERAND = 3;
  localparam int unsigned COUNT_TAKEN = 4;
  localparam int unsigned COUNT_DRAINED = 5;
  localparam int unsigned COUNT_LOADS = 6;
  localparam int unsigned NUM_COUNTS = 7;

  logic        [NUM_COUNTS-1:0] count_events;
  int unsigned                  checked_cycles;
  int unsigned                  counts         [NUM_COUNTS];

  // Consecutive stopped fetches up to the cycle before (simulation only).
  /* verilator lint_off PROCASSINIT */
  int unsigned                  stop_run = 0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    stop_run <= fetch_stop_i ? stop_run + 1 : 0;
  end

  assign count_events[COUNT_RT_LEVEL] = rt_i.valid;
  assign count_events[COUNT_P2_LEVEL] = p2_i.valid;
  assign count_events[COUNT_P3_LEVEL] = p3_i.valid;
  assign count_events[COUNT_IN_OPERAND] = (rt_i.valid && rt_reads_input)
      || (p2_i.valid && p2_reads_input) || (p3_i.valid && p3_reads_input);
  assign count_events[COUNT_TAKEN] = rt_resolves_taken;
  assign count_events[COUNT_DRAINED] = stop_run >= 4;
  assign count_events[COUNT_LOADS] = load_i;

  // Only the two-machine report gives the cycles stood down for an expected
  // upset; the output is left open here on purpose.
  /* verilator lint_off PINCONNECTEMPTY */
  ec_sva_count #(
      .NUM_EVENTS(NUM_COUNTS)
  ) u_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .upset_expected_i (upset_expected),
      .events_i         (count_events),
      .checked_cycles_o (checked_cycles),
      .disabled_cycles_o(),
      .event_counts_o   (counts),
      .reset_seen_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  final begin
    $display(
        "COVER sva %m: %0d cycles checked; level invariant on a valid slot: RT %0d, P2 %0d, P3 %0d",
        checked_cycles, counts[COUNT_RT_LEVEL], counts[COUNT_P2_LEVEL], counts[COUNT_P3_LEVEL]);
    $display("COVER sva %m: in-operand %0d, taken branches resolved %0d, drained %0d, loads %0d",
             counts[COUNT_IN_OPERAND], counts[COUNT_TAKEN], counts[COUNT_DRAINED],
             counts[COUNT_LOADS]);
    if (counts[COUNT_RT_LEVEL] == 0) begin
      $display("TEST FAILED: sva %m: no valid RT slot was checked");
    end
  end

endmodule
