// Concurrent assertions of echo_check's control at the top level, bound into
// every instance: the switch pair (both copies equal, ack the AND of both,
// ack six cycles after a capture), the fault latch on the top level's
// mismatch and clearing load, the pins against checked writes and SAFE_OUT,
// and the guard against both copies' pending bank.
module ec_top_ctrl_sva (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           req_valid_i,
    input ec_pkg::switch_status_t                         status_a_i,
    input ec_pkg::switch_status_t                         status_b_i,
    input logic                                           ack_a_i,
    input logic                                           ack_b_i,
    input logic                                           cfg_ack_i,
    input logic                                           clear_a_i,
    input logic                                           clear_b_i,
    input logic                                           pending_a_i,
    input logic                                           pending_bank_a_i,
    input logic                                           started_a_i,
    input logic                                           pipe_bank_i,
    input logic                                           shadow_bank_i,
    input ec_pkg::fault_cause_t                           mismatch_i,
    input logic                                           fault_i,
    input logic                                           fault_latched_i,
    input ec_pkg::fault_cause_t                           fault_cause_i,
    input logic                                           out_we_i,
    input logic                   [ec_pkg::OUT_IDX_W-1:0] out_idx_i,
    input ec_pkg::data_t                                  out_data_i,
    input ec_pkg::out_vec_t                               out_i,
    input ec_pkg::out_vec_t                               safe_out_i,
    input logic                                           prog_valid_i,
    input logic                                           prog_bank_i,
    input logic                                           prog_err_i
);

  // Set by a bench, through a hierarchical reference, while it forces an
  // upset into a switch copy, a fault flop or an output copy and until a
  // reset; nothing in the design writes it. Upsets in either machine's data
  // path leave every property below true.
  bit               upset_expected = 1'b0;

  // A reset has been applied (from the shared counter module below).
  logic             reset_seen_q;

  logic             any_mismatch;
  logic             clear_load;
  logic             out_safe;
  logic             capture;
  logic             recovery_load;
  logic             banks_differ;
  logic             copies_differ;
  ec_pkg::out_vec_t out_next;

  // The specification's compares: the bank selects in every cycle but a
  // recovery load (both switch copies in LOAD while the fault is latched);
  // the copies as a whole, without their started flags in a recovery load
  // (both set them at that edge).
  function automatic logic copies_differ_f(input ec_pkg::switch_status_t status_a,
                                           input ec_pkg::switch_status_t status_b,
                                           input logic recovery);
    ec_pkg::switch_status_t compared_a;
    ec_pkg::switch_status_t compared_b;
    compared_a = status_a;
    compared_b = status_b;
    if (recovery) begin
      compared_a.started = 1'b0;
      compared_b.started = 1'b0;
    end
    return compared_a != compared_b;
  endfunction

  assign recovery_load = status_a_i.state == ec_pkg::SW_LOAD &&
      status_b_i.state == ec_pkg::SW_LOAD && fault_latched_i;
  assign banks_differ = pipe_bank_i != shadow_bank_i;
  assign copies_differ = copies_differ_f(status_a_i, status_b_i, recovery_load);
  assign any_mismatch = mismatch_i != '0;
  assign clear_load = clear_a_i && clear_b_i;
  assign out_safe = fault_i || any_mismatch || clear_a_i || clear_b_i;
  assign capture = req_valid_i && status_a_i.state == ec_pkg::SW_IDLE;

  // The request the output ports took in the cycle before (their commit
  // registers; SAFE_OUT out of reset), and the pins one cycle on from it.
  logic                                  req_safe_q;
  logic                                  req_we_q;
  logic          [ec_pkg::OUT_IDX_W-1:0] req_idx_q;
  ec_pkg::data_t                         req_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_safe_q <= 1'b1;
      req_we_q   <= 1'b0;
      req_idx_q  <= '0;
      req_data_q <= '0;
    end else begin
      req_safe_q <= out_safe;
      req_we_q   <= out_we_i;
      req_idx_q  <= out_idx_i;
      req_data_q <= out_data_i;
    end
  end

  always_comb begin
    out_next = out_i;
    if (req_safe_q) begin
      out_next = safe_out_i;
    end else if (req_we_q) begin
      out_next[req_idx_q] = req_data_q;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen_q || upset_expected);

  // verilog_format: off
  // ---------------------------------------------------------------------------
  // Switch pair
  // ---------------------------------------------------------------------------
  a_top_switch_copies_equal :
  assert property (status_a_i == status_b_i)
  else $error("a_top_switch_copies_equal: the switch controller copies differ");

  a_top_ack_and :
  assert property (cfg_ack_i == (ack_a_i && ack_b_i))
  else $error("a_top_ack_and: cfg_ack_o is not the AND of both copies' ack");

  a_top_ack_cycle6 :
  assert property (capture |=> !cfg_ack_i [* 5] ##1 cfg_ack_i)
  else $error("a_top_ack_cycle6: cfg_ack_o not high in cycle 6 of a switch");

  // ---------------------------------------------------------------------------
  // Fault latch on the top level's mismatch and clearing load. These and the
  // pin properties hold whatever the checker reports and whichever copy an
  // upset hits, so they stay on through a bench's upset window: that is where
  // the mismatches are.
  // ---------------------------------------------------------------------------
  a_top_fault_sets :
  assert property (disable iff (!rst_ni || !reset_seen_q)
                   any_mismatch |=> fault_i)
  else $error("a_top_fault_sets: a mismatch did not latch fault_o");

  a_top_fault_holds :
  assert property (disable iff (!rst_ni || !reset_seen_q)
                   fault_i && !(clear_load && !any_mismatch) |=> fault_i)
  else $error("a_top_fault_holds: fault_o fell without a clearing load");

  a_top_fault_clears :
  assert property (disable iff (!rst_ni || !reset_seen_q)
                   clear_load && !any_mismatch |=> !fault_i && fault_cause_i == '0)
  else $error("a_top_fault_clears: a clearing load left the fault");

  a_top_cause_first :
  assert property (disable iff (!rst_ni || !reset_seen_q)
                   any_mismatch && !fault_i |=> fault_cause_i == $past(mismatch_i))
  else $error("a_top_cause_first: fault_cause_o is not the first mismatch's bits");

  // ---------------------------------------------------------------------------
  // Pins: a checked write or SAFE_OUT, nothing else
  // ---------------------------------------------------------------------------
  a_top_out_next :
  assert property (disable iff (!rst_ni || !reset_seen_q)
                   1'b1 |=> out_i == $past(out_next))
  else $error("a_top_out_next: out_o moved other than by a checked write or to SAFE_OUT");

  a_top_out_safe_after_mismatch :
  assert property (disable iff (!rst_ni || !reset_seen_q)
                   any_mismatch |=> ##1 out_i == safe_out_i)
  else $error("a_top_out_safe_after_mismatch: out_o not SAFE_OUT two cycles after a mismatch");
  // verilog_format: on

  a_top_out_reset_safe :
  assert property (@(posedge clk_i) !rst_ni |-> out_i == safe_out_i)
  else $error("a_top_out_reset_safe: out_o not SAFE_OUT in reset");

  // A difference of the two machines' bank selects is a PC mismatch in its
  // own cycle, except in a recovery load, which overwrites both selects
  // with the pipe empty. The switch cause is the copies' compare,
  // and fault_o rises with it in the same cycle. These hold under any
  // upset, so the upset window leaves them on.
  a_top_bank_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen_q)
                   banks_differ && !recovery_load |-> mismatch_i.pc_mismatch)
  else $error("a_top_bank_compare: bank selects differ without a PC mismatch");

  a_top_switch_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen_q)
                   mismatch_i.switch_mismatch == copies_differ)
  else $error("a_top_switch_compare: the switch cause is not the copies' compare");

  a_top_switch_fault_now :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen_q)
                   copies_differ |-> fault_i)
  else $error("a_top_switch_fault_now: switch copies differ without fault_o in that cycle");

  // verilog_format: off
  // ---------------------------------------------------------------------------
  // Guard: copy A's view of the active and pending banks gives the same drop
  // ---------------------------------------------------------------------------
  a_top_guard_pending :
  assert property (prog_valid_i && pending_a_i && prog_bank_i == pending_bank_a_i |=> prog_err_i)
  else $error("a_top_guard_pending: a write to the pending bank was not dropped");

  a_top_guard_active :
  assert property (prog_valid_i && started_a_i &&
                   (prog_bank_i == pipe_bank_i || prog_bank_i == shadow_bank_i) |=> prog_err_i)
  else $error("a_top_guard_active: a write to an active bank was not dropped");
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Evaluation counts: the switch and guard group stands down in an upset
  // window, the fault and pin group does not
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_CAPTURE = 0;
  localparam int unsigned COUNT_DROP = 1;
  localparam int unsigned NUM_COUNTS = 2;
  localparam int unsigned COUNT_MISMATCH = 0;
  localparam int unsigned COUNT_CLEAR_LOAD = 1;
  localparam int unsigned COUNT_OUT_WRITE = 2;
  localparam int unsigned COUNT_LOAD_EXEMPT = 3;
  localparam int unsigned NUM_ALWAYS_COUNTS = 4;

  logic        [       NUM_COUNTS-1:0] count_events;
  logic        [NUM_ALWAYS_COUNTS-1:0] always_events;
  int unsigned                         checked_cycles;
  int unsigned                         disabled_cycles;
  int unsigned                         always_cycles;
  int unsigned                         always_unused;
  int unsigned                         counts          [       NUM_COUNTS];
  int unsigned                         always_counts   [NUM_ALWAYS_COUNTS];

  assign count_events[COUNT_CAPTURE] = capture;
  assign count_events[COUNT_DROP] = prog_err_i;
  assign always_events[COUNT_MISMATCH] = any_mismatch;
  assign always_events[COUNT_CLEAR_LOAD] = clear_load;
  assign always_events[COUNT_OUT_WRITE] = out_we_i && !out_safe;
  assign always_events[COUNT_LOAD_EXEMPT] = recovery_load &&
      (banks_differ || status_a_i.started != status_b_i.started);

  ec_sva_count #(
      .NUM_EVENTS(NUM_ALWAYS_COUNTS)
  ) u_always_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .upset_expected_i (1'b0),
      .events_i         (always_events),
      .checked_cycles_o (always_cycles),
      .disabled_cycles_o(always_unused),
      .event_counts_o   (always_counts),
      .reset_seen_o     ()
  );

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
      .reset_seen_o     (reset_seen_q)
  );

  final begin
    $display(
        "COVER sva %m: switch and guard: %0d cycles checked, %0d off for an expected upset, %0d switch captures, %0d dropped program writes; fault and pins: %0d cycles checked, %0d mismatch cycles, %0d clearing loads, %0d checked writes, %0d recovery loads with a bank or started difference left out",
        checked_cycles, disabled_cycles, counts[COUNT_CAPTURE], counts[COUNT_DROP], always_cycles,
        always_counts[COUNT_MISMATCH], always_counts[COUNT_CLEAR_LOAD],
        always_counts[COUNT_OUT_WRITE], always_counts[COUNT_LOAD_EXEMPT]);
    if (counts[COUNT_CAPTURE] == 0) begin
      $display("TEST FAILED: sva %m: no switch was captured");
    end
  end

endmodule
