// Fault controller: any detection stops both switches in the same cycle,
// sets both fault latches (one flop per channel, each able only to stop
// its own switch) and records the first cause; a keyed clear while the
// channel's view shows engage resets a latch.
module brake_fault (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  brake_pkg::cause_t                         det_i,
    input  logic                                      clear_i,
    input  logic              [brake_pkg::NUM_CH-1:0] engage_i,
    output logic              [brake_pkg::NUM_CH-1:0] kill_o,
    output logic              [brake_pkg::NUM_CH-1:0] latch_o,
    output brake_pkg::cause_t                         det_o,
    output brake_pkg::cause_t                         cause_o
);

  logic              [brake_pkg::NUM_CH-1:0] latch_q;
  brake_pkg::cause_t                         cause_q;
  brake_pkg::cause_t                         det;
  logic                                      det_any;

  // The latches cross-check each other: a difference is a detection.
  always_comb begin
    det       = det_i;
    det.por   = 1'b0;
    det.latch = (latch_q[brake_pkg::CH_A] != latch_q[brake_pkg::CH_B]);
  end
  assign det_any = |det;

  // Reset latches the fault: no release after reset without a keyed clear.
  // The two latches are twins; keep stops synthesis from merging them.
  for (genvar ch = 0; ch < brake_pkg::NUM_CH; ch++) begin : g_latch
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        latch_q[ch] <= 1'b1;
      end else if (det_any) begin
        latch_q[ch] <= 1'b1;
      end else if (clear_i && engage_i[ch]) begin
        latch_q[ch] <= 1'b0;
      end
    end
    assign kill_o[ch] = latch_q[ch] || det_any;
  end

  // First detection since the last clear; a detection wins over a clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= brake_pkg::CAUSE_RESET;
    end else if (det_any && (cause_q == '0 || clear_i)) begin
      cause_q <= det;
    end else if (clear_i && !det_any) begin
      cause_q <= '0;
    end
  end

  assign latch_o = latch_q;
  assign det_o   = det;
  assign cause_o = cause_q;

`ifndef SYNTHESIS
  // verilog_format: off
  a_detection_latches_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni) det_any |=> &latch_q)
  else $error("brake_fault: a detection did not set both latches");

  a_latch_falls_only_on_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 $fell(latch_q[brake_pkg::CH_A]) |-> $past(clear_i && engage_i[brake_pkg::CH_A]))
  else $error("brake_fault: latch A cleared without a keyed clear at engage");

  a_latch_b_falls_only_on_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 $fell(latch_q[brake_pkg::CH_B]) |-> $past(clear_i && engage_i[brake_pkg::CH_B]))
  else $error("brake_fault: latch B cleared without a keyed clear at engage");

  // A set latch stays set through any command sequence until a keyed clear
  // with its own view at engage.
  for (genvar ch = 0; ch < brake_pkg::NUM_CH; ch++) begin : g_latch_check
    a_latch_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      latch_q[ch] && !(clear_i && engage_i[ch]) |=> latch_q[ch])
    else $error("brake_fault: a latch fell without a keyed clear at engage");
  end
  // verilog_format: on
`endif

endmodule
