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

  assign pulse_o = run_i && (wide_t'(tcnt_q) >= start) && (wide_t'(tcnt_q) < start + wide_t'(width_i));
  assign fault_o = run_i && pend_q && at_check && fb_i && !fell_q;

`ifndef SYNTHESIS
  // verilog_format: off
  a_no_pulse_when_engaged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run_i |-> !pulse_o && !fault_o)
  else $error("brake_tpulse: pulse or check while not released");

  a_fault_only_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_o |-> pend_q && !fell_q)
  else $error("brake_tpulse: check fault without a pending pulse");
  // verilog_format: on
`endif

endmodule
