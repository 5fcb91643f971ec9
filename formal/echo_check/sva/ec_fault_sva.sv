// Concurrent assertions of ec_fault_ctrl, bound into every instance: the
// fault latch of the proof (set by any mismatch, held until a clear without
// a mismatch or a reset, cause of the first mismatching cycle), from the
// ports alone and for any pattern of the two clear bits.
module ec_fault_sva (
    input logic                       clk_i,
    input logic                       rst_ni,
    input ec_pkg::fault_cause_t       mismatch_i,
    input logic                 [1:0] clear_i,
    input logic                       fault_i,
    input ec_pkg::fault_cause_t       fault_cause_i
);

  // Set by a bench, through a hierarchical reference, while it forces an
  // upset into a fault flop and until a reset; nothing in the design writes
  // it.
  bit   upset_expected = 1'b0;

  // A reset has been applied (from the shared counter module below).
  logic reset_seen_q;

  logic any_mismatch;
  logic clear_both;
  logic clear_any;
  assign any_mismatch = mismatch_i != '0;
  assign clear_both   = &clear_i;
  assign clear_any    = |clear_i;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen_q || upset_expected);

  // verilog_format: off
  a_fault_sets :
  assert property (any_mismatch |=> fault_i)
  else $error("a_fault_sets: a mismatch did not latch the fault");

  // One clear bit clears one of the two fault flops; the fault falls only
  // after a clear in a cycle without a mismatch.
  a_fault_holds :
  assert property (fault_i && !(clear_any && !any_mismatch) |=> fault_i)
  else $error("a_fault_holds: the fault fell without a clear");

  a_fault_clears :
  assert property (clear_both && !any_mismatch |=> !fault_i && fault_cause_i == '0)
  else $error("a_fault_clears: a clear of both copies left the fault or its cause");

  a_fault_rises_on_mismatch :
  assert property (!fault_i && !any_mismatch |=> !fault_i)
  else $error("a_fault_rises_on_mismatch: the fault rose without a mismatch");

  a_cause_first :
  assert property (any_mismatch && !fault_i |=> fault_cause_i == $past(mismatch_i))
  else $error("a_cause_first: cause %0h, first mismatch %0h", $sampled(fault_cause_i),
              $past(mismatch_i));

  a_cause_holds :
  assert property (fault_i && !(clear_both && !any_mismatch) |=> $stable(fault_cause_i))
  else $error("a_cause_holds: the cause changed while the fault was latched");
  // verilog_format: on

  // Reset clears the fault and its cause without waiting for an edge.
  a_fault_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !fault_i && fault_cause_i == '0)
  else $error("a_fault_reset: fault or cause set in reset");

  // ---------------------------------------------------------------------------
  // Evaluation counts
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_SET = 0;
  localparam int unsigned COUNT_HELD_MISMATCH = 1;
  localparam int unsigned COUNT_CLEAR = 2;
  localparam int unsigned COUNT_CLEAR_OVERRULED = 3;
  localparam int unsigned NUM_COUNTS = 4;

  logic        [NUM_COUNTS-1:0] count_events;
  int unsigned                  checked_cycles;
  int unsigned                  disabled_cycles;
  int unsigned                  counts          [NUM_COUNTS];

  assign count_events[COUNT_SET] = any_mismatch && !fault_i;
  assign count_events[COUNT_HELD_MISMATCH] = any_mismatch && fault_i;
  assign count_events[COUNT_CLEAR] = fault_i && clear_both && !any_mismatch;
  assign count_events[COUNT_CLEAR_OVERRULED] = fault_i && clear_any && any_mismatch;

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
        "COVER sva %m: %0d cycles checked, %0d off for an expected upset, %0d faults set, %0d mismatches while faulted, %0d clears, %0d clears overruled by a mismatch",
        checked_cycles, disabled_cycles, counts[COUNT_SET], counts[COUNT_HELD_MISMATCH],
        counts[COUNT_CLEAR], counts[COUNT_CLEAR_OVERRULED]);
  end

endmodule
