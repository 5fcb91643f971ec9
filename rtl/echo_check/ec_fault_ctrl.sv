// echo-check fault controller: two fault flops, ORed onto fault_o so that an
// upset in either can only raise the fault, and a record of the causes of
// the first mismatching cycle.
module ec_fault_ctrl (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ec_pkg::fault_cause_t       mismatch_i,
    input  logic                 [1:0] clear_i,
    output logic                       fault_o,
    output ec_pkg::fault_cause_t       fault_cause_o
);

  // Clear bit of each fault flop: copy A's clearing load (bit 0) clears
  // flop A, copy B's (bit 1) flop B.
  localparam int unsigned CLEAR_A = 0;
  localparam int unsigned CLEAR_B = 1;

  logic any_mismatch;
  logic clear_both;
  logic fault_a_q;
  logic fault_b_q;
  ec_pkg::fault_cause_t cause_q;

  assign any_mismatch = |mismatch_i;
  assign clear_both   = clear_i[CLEAR_A] && clear_i[CLEAR_B];

  // A mismatch in the cycle of a clearing load wins: the fault stays set.
  // The two flops differ only in their clear bit; keep stops synthesis from
  // merging them when both clear bits come from equivalent logic.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_a_q <= 1'b0;
    end else if (any_mismatch) begin
      fault_a_q <= 1'b1;
    end else if (clear_i[CLEAR_A]) begin
      fault_a_q <= 1'b0;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_b_q <= 1'b0;
    end else if (any_mismatch) begin
      fault_b_q <= 1'b1;
    end else if (clear_i[CLEAR_B]) begin
      fault_b_q <= 1'b0;
    end
  end

  // Cause record: loads the first mismatching cycle's bits only while no
  // fault is latched, and clears with a clearing load of both copies.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
    end else if (any_mismatch && !fault_o) begin
      cause_q <= mismatch_i;
    end else if (clear_both && !any_mismatch) begin
      cause_q <= '0;
    end
  end

  assign fault_o = fault_a_q || fault_b_q;
  assign fault_cause_o = cause_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // Every mismatch latches the fault at the end of its cycle.
  a_mismatch_latches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    any_mismatch |=> fault_o)
  else $error("ec_fault_ctrl: mismatch did not latch the fault");

  // The fault stays high until a clear in a cycle without mismatch.
  a_fault_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_o && (!(|clear_i) || any_mismatch) |=> fault_o)
  else $error("ec_fault_ctrl: fault_o fell without a clear");

  // A clearing load of both copies without mismatch clears the fault.
  a_clear_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_both && !any_mismatch |=> !fault_o && fault_cause_o == '0)
  else $error("ec_fault_ctrl: clearing load did not clear the fault");

  // The fault rises only from a mismatch.
  a_fault_rises_on_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fault_o && !any_mismatch |=> !fault_o)
  else $error("ec_fault_ctrl: fault_o rose without a mismatch");

  // The cause record holds the first mismatching cycle's bits.
  a_first_cause_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    any_mismatch && !fault_o |=> fault_cause_o == $past(mismatch_i))
  else $error("ec_fault_ctrl: first cause not recorded");

  a_cause_holds_while_faulted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_o && !(clear_both && !any_mismatch) |=> $stable(fault_cause_o))
  else $error("ec_fault_ctrl: cause changed while the fault was latched");
  // verilog_format: on
`endif

endmodule
