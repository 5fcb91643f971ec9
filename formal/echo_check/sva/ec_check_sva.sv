// Concurrent assertions of echo_check, bound into the top level: the
// two-machine properties of the proof harness (no mismatch, checker PC equal
// to the virtual PC, equal register files and banks), and the store holding,
// under every valid slot, the word that slot was fetched with.
module ec_check_sva (
    input logic                                                               clk_i,
    input logic                                                               rst_ni,
    input ec_pkg::fault_cause_t                                               shadow_mismatch_i,
    input logic                                                               switch_mismatch_i,
    input logic                                                               retire_valid_i,
    input ec_pkg::pc_t                                                        pipe_vpc_i,
    input ec_pkg::pc_t                                                        shadow_pc_i,
    input logic                                                               pipe_br_taken_i,
    input logic                                                               shadow_taken_i,
    input ec_pkg::rf_vec_t                                                    pipe_rf_i,
    input ec_pkg::rf_vec_t                                                    shadow_rf_i,
    input logic                                                               pipe_bank_i,
    input logic                                                               shadow_bank_i,
    input ec_pkg::pc_t                                                        pipe_pc_i,
    input ec_pkg::instr_t                                                     pipe_data_i,
    input logic                                                               p3_valid_i,
    input logic                                                               p2_valid_i,
    input logic                                                               rt_valid_i,
    input logic                 [ec_pkg::PROG_DEPTH-1:0][ec_pkg::INSTR_W-1:0] bank0_i,
    input logic                 [ec_pkg::PROG_DEPTH-1:0][ec_pkg::INSTR_W-1:0] bank1_i
);

  // Set by a bench, through a hierarchical reference, from the moment it
  // forces an upset into either machine (a register file entry, a flop) until
  // both machines hold one architectural state again: after the clearing
  // switch's load, or a reset. While it is set the properties below are off,
  // since an upset is meant to make the machines differ and the checker fire.
  // Nothing in the design writes it.
  bit upset_expected = 1'b0;

  // ---------------------------------------------------------------------------
  // Ghost slots: PC and word of each slot at its fetch
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ec_pkg::pc_t    pc;
    ec_pkg::instr_t word;
  } fetched_t;

  fetched_t fetched_p3_q;
  fetched_t fetched_p2_q;
  fetched_t fetched_rt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_p3_q <= '0;
      fetched_p2_q <= '0;
      fetched_rt_q <= '0;
    end else begin
      fetched_p3_q <= '{pc: pipe_pc_i, word: pipe_data_i};
      fetched_p2_q <= fetched_p3_q;
      fetched_rt_q <= fetched_p2_q;
    end
  end

  // The word the pipeline's bank holds now at a PC.
  function automatic ec_pkg::instr_t store_word(input ec_pkg::pc_t at);
    return pipe_bank_i ? bank1_i[at] : bank0_i[at];
  endfunction

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || upset_expected);

  // verilog_format: off
  // ---------------------------------------------------------------------------
  // The two machines hold one architectural state
  // ---------------------------------------------------------------------------
  // Without an upset the checker never reports a mismatch.
  a_no_mismatch :
  assert property (shadow_mismatch_i == '0)
  else $error("a_no_mismatch: checker reports wa %0b wd %0b pc %0b (checker pc %0d, vpc %0d)",
              $sampled(shadow_mismatch_i.wa_mismatch), $sampled(shadow_mismatch_i.wd_mismatch),
              $sampled(shadow_mismatch_i.pc_mismatch), $sampled(shadow_pc_i),
              $sampled(pipe_vpc_i));

  // The two switch controller copies agree (the top level's own compare).
  a_no_switch_mismatch :
  assert property (!switch_mismatch_i)
  else $error("a_no_switch_mismatch: the switch controller copies differ");

  // The checker's PC is the virtual PC in every cycle.
  a_shadow_pc :
  assert property (shadow_pc_i == pipe_vpc_i)
  else $error("a_shadow_pc: checker pc %0d, vpc %0d", $sampled(shadow_pc_i),
              $sampled(pipe_vpc_i));

  // The checker resolves the same branch BR holds.
  a_shadow_taken :
  assert property (shadow_taken_i == pipe_br_taken_i)
  else $error("a_shadow_taken: checker taken %0b, BR taken %0b", $sampled(shadow_taken_i),
              $sampled(pipe_br_taken_i));

  a_rf_equal :
  assert property (shadow_rf_i == pipe_rf_i)
  else $error("a_rf_equal: checker and pipeline register files differ");

  a_bank_equal :
  assert property (shadow_bank_i == pipe_bank_i)
  else $error("a_bank_equal: checker bank %0d, pipeline bank %0d", $sampled(shadow_bank_i),
              $sampled(pipe_bank_i));

  // ---------------------------------------------------------------------------
  // The store under a valid slot still holds its fetched word, so the level
  // invariants on carried words are those on the store's contents
  // ---------------------------------------------------------------------------
  a_p3_word_in_store :
  assert property (p3_valid_i |-> fetched_p3_q.word == store_word(fetched_p3_q.pc))
  else $error("a_p3_word_in_store: word at pc %0d changed under P3", $sampled(fetched_p3_q.pc));

  a_p2_word_in_store :
  assert property (p2_valid_i |-> fetched_p2_q.word == store_word(fetched_p2_q.pc))
  else $error("a_p2_word_in_store: word at pc %0d changed under P2", $sampled(fetched_p2_q.pc));

  a_rt_word_in_store :
  assert property (rt_valid_i |-> fetched_rt_q.word == store_word(fetched_rt_q.pc))
  else $error("a_rt_word_in_store: word at pc %0d changed under RT", $sampled(fetched_rt_q.pc));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Evaluation counts
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_RETIREMENTS = 0;
  localparam int unsigned COUNT_IN_FLIGHT = 1;
  localparam int unsigned NUM_COUNTS = 2;

  logic        [NUM_COUNTS-1:0] count_events;
  int unsigned                  checked_cycles;
  int unsigned                  disabled_cycles;
  int unsigned                  counts          [NUM_COUNTS];

  assign count_events[COUNT_RETIREMENTS] = retire_valid_i;
  assign count_events[COUNT_IN_FLIGHT]   = p3_valid_i || p2_valid_i || rt_valid_i;

  ec_sva_count #(
      .NUM_EVENTS(NUM_COUNTS)
  ) u_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .upset_expected_i (upset_expected),
      .events_i         (count_events),
      .checked_cycles_o (checked_cycles),
      .disabled_cycles_o(disabled_cycles),
      .event_counts_o   (counts),
      .reset_seen_o     ()
  );

  final begin
    $display(
        "COVER sva %m: %0d cycles checked, %0d retirements compared, %0d with slots in flight, %0d cycles off for an expected upset",
        checked_cycles, counts[COUNT_RETIREMENTS], counts[COUNT_IN_FLIGHT], disabled_cycles);
    if (counts[COUNT_RETIREMENTS] == 0) begin
      $display("TEST FAILED: sva %m: no retirement was compared");
    end
  end

endmodule
