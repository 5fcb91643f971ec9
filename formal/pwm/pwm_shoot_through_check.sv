// Shoot-through checker of the pwm output pairs, written from the
// specification alone: high and low side never on in the same cycle, and
// each side off for at least MIN_DEAD clocks after the other turned off (a
// reset counts as turning both off). The proof and every bench use it.
module pwm_shoot_through_check #(
    parameter int unsigned NUM_CH   = 3,
    parameter int unsigned MIN_DEAD = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NUM_CH-1:0] hi_i,
    input logic [NUM_CH-1:0] lo_i
);

  localparam int unsigned COUNT_W = $clog2(MIN_DEAD + 1);
  localparam logic [COUNT_W-1:0] DEAD_SATURATED = COUNT_W'(MIN_DEAD);

  // Clocks since each side was last seen on, saturating at MIN_DEAD; held
  // at zero in reset, so a side's turn-off by reset is a turn-off too.
  logic [NUM_CH-1:0][COUNT_W-1:0] hi_off_count_q;
  logic [NUM_CH-1:0][COUNT_W-1:0] lo_off_count_q;
  logic [NUM_CH-1:0]              overlap;
  logic [NUM_CH-1:0]              short_dead;
  logic                           armed;

`ifdef PWM_FORMAL
  assign armed = 1'b1;
`else
  // In simulation every flop starts random and an asynchronous reset whose
  // level was already low at time 0 acts only at the first clock edge: the
  // check starts after that edge.
  logic armed_q = 1'b0;
  always @(posedge clk_i) armed_q <= 1'b1;
  assign armed = armed_q;
`endif

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_pair
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hi_off_count_q[ch] <= '0;
        lo_off_count_q[ch] <= '0;
      end else begin
        if (hi_i[ch]) begin
          hi_off_count_q[ch] <= '0;
        end else if (hi_off_count_q[ch] < DEAD_SATURATED) begin
          hi_off_count_q[ch] <= hi_off_count_q[ch] + COUNT_W'(1);
        end
        if (lo_i[ch]) begin
          lo_off_count_q[ch] <= '0;
        end else if (lo_off_count_q[ch] < DEAD_SATURATED) begin
          lo_off_count_q[ch] <= lo_off_count_q[ch] + COUNT_W'(1);
        end
      end
    end

    assign overlap[ch] = armed && hi_i[ch] && lo_i[ch];
    assign short_dead[ch] = armed && ((hi_i[ch] && lo_off_count_q[ch] < DEAD_SATURATED)
        || (lo_i[ch] && hi_off_count_q[ch] < DEAD_SATURATED));

    a_never_both_on :
    assert property (@(posedge clk_i) !overlap[ch])
    else $error("pwm_shoot_through_check: pair %0d high and low side on together", ch);

    a_minimum_dead_time :
    assert property (@(posedge clk_i) !short_dead[ch])
    else $error("pwm_shoot_through_check: pair %0d side on within %0d clocks", ch, MIN_DEAD);
  end

`ifndef PWM_FORMAL
  // Cycle counts for the benches' figures: cycles sampled, cycles with a
  // pair on together, cycles with a side on too soon.
  int unsigned checked_cycles = 0;
  int unsigned overlap_cycles = 0;
  int unsigned short_dead_cycles = 0;
  always @(posedge clk_i) begin
    checked_cycles <= checked_cycles + 32'(armed);
    overlap_cycles <= overlap_cycles + 32'(|overlap);
    short_dead_cycles <= short_dead_cycles + 32'(|short_dead);
  end
`endif

endmodule
