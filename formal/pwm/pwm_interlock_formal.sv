// Proof harness of pwm_interlock on its own: free requests in every cycle
// and resets at any time; the shoot-through checker's assertions must hold
// for every request sequence. The covers show the proof is not vacuous:
// both sides switch, a side turns on exactly MIN_DEAD clocks after the
// other turned off, and a request is suppressed.
module pwm_interlock_formal #(
    parameter int unsigned MIN_DEAD = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_hi_i,
    input logic req_lo_i
);

  logic hi;
  logic lo;
  logic suppress;

  pwm_interlock #(
      .MIN_DEAD(MIN_DEAD)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_hi_i  (req_hi_i),
      .req_lo_i  (req_lo_i),
      .hi_o      (hi),
      .lo_o      (lo),
      .suppress_o(suppress)
  );

  pwm_shoot_through_check #(
      .NUM_CH  (1),
      .MIN_DEAD(MIN_DEAD)
  ) u_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .hi_i  (hi),
      .lo_i  (lo)
  );

  // Formal-only first-cycle marker: the proof starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      m_start_in_reset : assume (!rst_ni);
    end
  end

  // Registered copies for the covers: the previous outputs and the clocks
  // since the low side was last on (saturating above MIN_DEAD).
  localparam int unsigned GAP_W = $clog2(MIN_DEAD + 2);
  logic hi_q;
  logic lo_q;
  logic [GAP_W-1:0] lo_gap_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_q     <= 1'b0;
      lo_q     <= 1'b0;
      lo_gap_q <= '0;
    end else begin
      hi_q <= hi;
      lo_q <= lo;
      if (lo) begin
        lo_gap_q <= '0;
      end else if (lo_gap_q <= GAP_W'(MIN_DEAD)) begin
        lo_gap_q <= lo_gap_q + GAP_W'(1);
      end
    end
  end

  c_high_side_on :
  cover property (@(posedge clk_i) rst_ni && hi);
  c_low_side_on :
  cover property (@(posedge clk_i) rst_ni && lo);
  c_low_then_high_at_minimum :
  cover property (@(posedge clk_i) rst_ni && hi && !hi_q && lo_gap_q == GAP_W'(MIN_DEAD));
  c_high_off_low_off :
  cover property (@(posedge clk_i) rst_ni && hi_q && !hi && !lo);
  c_suppression :
  cover property (@(posedge clk_i) rst_ni && suppress && lo_q);
  c_both_requested_suppressed :
  cover property (@(posedge clk_i) rst_ni && req_hi_i && req_lo_i && suppress && !hi && !lo);

endmodule
