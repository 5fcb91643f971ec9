// Dead band of one channel: picks each side's command from the action
// qualifier outputs (complementary, inverted complementary or independent)
// and delays each side's turn-on by its delay; turn-off is immediate.
module pwm_deadband (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           aq_a_i,
    input  logic           aq_b_i,
    input  logic           db_dual_i,
    input  logic           db_inv_i,
    input  logic           db_src_i,
    input  pwm_pkg::dead_t red_i,
    input  pwm_pkg::dead_t fed_i,
    output logic           db_hi_o,
    output logic           db_lo_o
);

  localparam int unsigned SIDE_HI = 0;
  localparam int unsigned SIDE_LO = 1;
  localparam int unsigned NUM_SIDES = 2;
  localparam pwm_pkg::dead_t DEAD_ONE = pwm_pkg::dead_t'(1);

  logic source;
  logic [NUM_SIDES-1:0] cmd;
  pwm_pkg::dead_t [NUM_SIDES-1:0] delay;
  logic [NUM_SIDES-1:0] out_q;
  logic [NUM_SIDES-1:0] out_d;
  pwm_pkg::dead_t [NUM_SIDES-1:0] count_q;
  pwm_pkg::dead_t [NUM_SIDES-1:0] count_d;

  // RED follows the source's rising edge and FED its falling edge, so the
  // side that turns on when the source rises takes RED.
  assign source = db_src_i ? aq_b_i : aq_a_i;
  always_comb begin
    if (db_dual_i) begin
      cmd[SIDE_HI]   = aq_a_i;
      cmd[SIDE_LO]   = aq_b_i;
      delay[SIDE_HI] = red_i;
      delay[SIDE_LO] = fed_i;
    end else if (db_inv_i) begin
      cmd[SIDE_HI]   = !source;
      cmd[SIDE_LO]   = source;
      delay[SIDE_HI] = fed_i;
      delay[SIDE_LO] = red_i;
    end else begin
      cmd[SIDE_HI]   = source;
      cmd[SIDE_LO]   = !source;
      delay[SIDE_HI] = red_i;
      delay[SIDE_LO] = fed_i;
    end
  end

  // Rising-edge delay per side: on after delay + 1 consecutive cycles of
  // command; a side already on stays on while commanded (a lowered or
  // raised delay never cuts a pulse).
  for (genvar side = 0; side < NUM_SIDES; side++) begin : g_side
    logic served;
    assign served = out_q[side] || (count_q[side] >= delay[side]);
    assign out_d[side] = cmd[side] && served;
    assign count_d[side] = !cmd[side] ? '0 : served ? count_q[side] : count_q[side] + DEAD_ONE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q   <= '0;
      count_q <= '0;
    end else begin
      out_q   <= out_d;
      count_q <= count_d;
    end
  end

  assign db_hi_o = out_q[SIDE_HI];
  assign db_lo_o = out_q[SIDE_LO];

`ifndef SYNTHESIS
  // verilog_format: off
  // A side turns off in the cycle after its command falls.
  a_off_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> (out_q & ~$past(cmd)) == '0)
  else $error("pwm_deadband: a side stayed on after its command fell");

  // In complementary modes the commands exclude each other, so the sides
  // registered from them do too.
  a_complementary_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(!db_dual_i) |-> !(out_q[SIDE_HI] && out_q[SIDE_LO]))
  else $error("pwm_deadband: both sides on in a complementary mode");
  // verilog_format: on
`endif

endmodule
