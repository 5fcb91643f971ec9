// Shoot-through interlock, the last stage of one channel pair: holds the two
// output registers and lets a side turn on only when the other side is off
// and has been off for at least MIN_DEAD clocks, whatever it is asked.
module pwm_interlock #(
    parameter int unsigned MIN_DEAD = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic req_hi_i,
    input  logic req_lo_i,
    output logic hi_o,
    output logic lo_o,
    output logic suppress_o
);

  // Off-time counters saturate at MIN_DEAD: only "at least MIN_DEAD" matters.
  localparam int unsigned GAP_W = (MIN_DEAD < 1) ? 1 : $clog2(MIN_DEAD + 1);
  typedef logic [GAP_W-1:0] gap_t;
  localparam gap_t GAP_FULL = gap_t'(MIN_DEAD);
  localparam gap_t GAP_ONE = gap_t'(1);

  logic hi_q;
  logic lo_q;
  gap_t hi_gap_q;
  gap_t lo_gap_q;
  logic hi_ok;
  logic lo_ok;
  logic hi_d;
  logic lo_d;
  gap_t hi_gap_d;
  gap_t lo_gap_d;

  // A side may be on next cycle only if the other side is off now and has
  // served its dead time; when both sides could turn on and both are asked
  // for, the tie turns neither on. A side already on keeps the other's _ok
  // low, so it stays on while requested.
  assign hi_ok = !lo_q && (lo_gap_q >= GAP_FULL);
  assign lo_ok = !hi_q && (hi_gap_q >= GAP_FULL);
  assign hi_d = req_hi_i && hi_ok && !(req_lo_i && lo_ok);
  assign lo_d = req_lo_i && lo_ok && !(req_hi_i && hi_ok);

  assign hi_gap_d = hi_d ? '0 : (hi_gap_q >= GAP_FULL) ? hi_gap_q : hi_gap_q + GAP_ONE;
  assign lo_gap_d = lo_d ? '0 : (lo_gap_q >= GAP_FULL) ? lo_gap_q : lo_gap_q + GAP_ONE;

  // Reset counts as both sides turning off: the gaps restart from 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_q     <= 1'b0;
      lo_q     <= 1'b0;
      hi_gap_q <= '0;
      lo_gap_q <= '0;
    end else begin
      hi_q     <= hi_d;
      lo_q     <= lo_d;
      hi_gap_q <= hi_gap_d;
      lo_gap_q <= lo_gap_d;
    end
  end

  assign hi_o = hi_q;
  assign lo_o = lo_q;
  assign suppress_o = (req_hi_i && !hi_d) || (req_lo_i && !lo_d);

`ifndef SYNTHESIS
  initial begin
    a_min_dead_range :
    assert (MIN_DEAD >= 1 && MIN_DEAD <= pwm_pkg::DEAD_MAX)
    else $fatal(1, "pwm_interlock: MIN_DEAD must be 1 to %0d", pwm_pkg::DEAD_MAX);
  end

  // verilog_format: off
  // Never both sides on. Simulation starts from random state that the
  // first reset clears (asynchronously in the hardware, at the first edge
  // in a simulator that sees no reset edge), so reset cycles are checked
  // from the second edge of a reset on.
  a_never_both_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hi_q && lo_q))
  else $error("pwm_interlock: high and low side on together");

  a_off_in_reset :
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> !hi_q && !lo_q)
  else $error("pwm_interlock: a side on during reset");

  // After a side turns off, the other stays off for MIN_DEAD cycles.
  a_dead_after_lo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(lo_q) |-> !hi_q [*MIN_DEAD])
  else $error("pwm_interlock: high side on within the dead time after the low side");

  a_dead_after_hi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $fell(hi_q) |-> !lo_q [*MIN_DEAD])
  else $error("pwm_interlock: low side on within the dead time after the high side");

  // A side is on only after a cycle in which it was requested and the
  // other side was off; its off-time counter is 0 while it is on.
  a_on_was_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hi_q |-> $past(req_hi_i) && $past(!lo_q))
  else $error("pwm_interlock: high side on without its request or with the low side on");

  a_lo_on_was_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lo_q |-> $past(req_lo_i) && $past(!hi_q))
  else $error("pwm_interlock: low side on without its request or with the high side on");

  a_gap_zero_while_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!hi_q || hi_gap_q == '0) && (!lo_q || lo_gap_q == '0))
  else $error("pwm_interlock: off-time counter not cleared while its side is on");

  // verilog_format: on
`endif

endmodule
