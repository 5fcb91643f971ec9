// Test pulses of one switch while released: an off-pulse of TP_WIDTH
// clocks once per TP_PERIOD, in this switch's slot (A first half, B second
// half), checked by the filtered feedback falling before the slot ends.
module brake_tpulse #(
    parameter bit SLOT = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             run_i,
    input  logic             fb_i,
    input  brake_pkg::time_t period_i,
    input  brake_pkg::time_t width_i,
    output logic             pulse_o,
    output logic             fault_o
);

  // One bit wider than a time: start + width never wraps.
  typedef logic [brake_pkg::TIME_W:0] wide_t;

  brake_pkg::time_t tcnt_q;
  logic             pend_q;
  logic             fell_q;
  brake_pkg::time_t quarter;
  brake_pkg::time_t half;
  wide_t            start;
  wide_t            check;
  logic             at_start;
  logic             at_check;
  logic             period_end;

  assign quarter = period_i >> 2;
  assign half    = period_i >> 1;
  if (SLOT) begin : g_slot_b
    assign start = wide_t'(quarter) + wide_t'(half);
    assign check = wide_t'(period_i) - 1'b1;
  end else begin : g_slot_a
    assign start = wide_t'(quarter);
    assign check = wide_t'(half) - 1'b1;
  end

  assign at_start   = (wide_t'(tcnt_q) == start);
  assign at_check   = (wide_t'(tcnt_q) == check);
  assign period_end = (wide_t'(tcnt_q) + 1'b1 >= wide_t'(period_i));

  // The test timer counts the cycles of a release modulo TP_PERIOD; keep
  // stops synthesis from merging it with the other channel's twin.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tcnt_q <= '0;
      pend_q <= 1'b0;
      fell_q <= 1'b0;
    end else begin
      if (!run_i || period_end) begin
        tcnt_q <= '0;
      end else begin
        tcnt_q <= tcnt_q + 1'b1;
      end
      pend_q <= run_i && (at_start || (pend_q && !at_check));
      fell_q <= run_i && pend_q && !at_check && (fell_q || !fb_i);
    end
  end

  assign pulse_o = run_i && (wide_t'(tcnt_q) >= start) &&
      (wide_t'(tcnt_q) < start + wide_t'(width_i));
  assign fault_o = run_i && pend_q && at_check && fb_i && !fell_q;

`ifndef SYNTHESIS
  // The test-pulse rule checked from its own decode of TP_PERIOD, not from
  // pend and fell: a fault only in the check cycle with the feedback high;
  // and after a start that opened a clean window (engaged or a check since
  // the last TP_PERIOD change) with TP_PERIOD unchanged since, the check
  // cycle is a fault exactly when the feedback was never seen low from
  // start + 1 to the check.
  wide_t rule_start;
  wide_t rule_check;
  logic  low_seen_q;
  logic  armed_q;
  logic  clean_q;
  wide_t period_q;
  assign rule_start = SLOT ? (wide_t'(period_i) >> 2) + (wide_t'(period_i) >> 1) :
      (wide_t'(period_i) >> 2);
  assign rule_check = SLOT ? wide_t'(period_i) - 1'b1 : (wide_t'(period_i) >> 1) - 1'b1;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_seen_q <= 1'b0;
      armed_q    <= 1'b0;
      clean_q    <= 1'b1;
      period_q   <= '0;
    end else begin
      period_q <= wide_t'(period_i);
      clean_q <= !run_i || (wide_t'(tcnt_q) == rule_check) ||
          (clean_q && (wide_t'(period_i) == period_q));
      if (wide_t'(tcnt_q) == rule_start) begin
        low_seen_q <= 1'b0;
        armed_q    <= run_i && clean_q && (wide_t'(period_i) == period_q);
      end else begin
        low_seen_q <= low_seen_q || !fb_i;
        armed_q    <= armed_q && run_i && (wide_t'(period_i) == period_q);
      end
    end
  end

  // verilog_format: off
  a_fault_only_at_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_o |-> run_i && (wide_t'(tcnt_q) == rule_check) && fb_i)
  else $error("brake_tpulse: test-pulse fault outside the check cycle or with the feedback low");

  a_check_by_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_i && armed_q && (wide_t'(period_i) == period_q) && (wide_t'(tcnt_q) == rule_check)
    |-> fault_o == (fb_i && !low_seen_q))
  else $error("brake_tpulse: check cycle verdict differs from the feedback seen since the start");
  // verilog_format: on
`endif

endmodule
