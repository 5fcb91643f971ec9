// Unit timer: every UT_PERIOD cycles latches the position and the net count
// (up minus down) of the period, independent of wrap, load and index reset.
module qei_unit_timer (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  qei_pkg::pos_t        pos_i,
    input  logic                 count_up_i,
    input  logic                 count_dn_i,
    input  logic                 enable_i,
    input  logic          [31:0] period_i,
    output qei_pkg::pos_t        ut_pos_o,
    output logic          [31:0] ut_delta_o,
    output logic                 timeout_o
);

  localparam logic [31:0] CNT_FIRST = 32'd1;

  logic          [31:0] ut_cnt_q;
  logic          [31:0] acc_q;
  qei_pkg::pos_t        ut_pos_q;
  logic          [31:0] ut_delta_q;

  logic          [31:0] step;
  logic                 timeout;

  // Two's complement step of this cycle's count: +1, -1 or 0.
  assign step = count_up_i ? 32'd1 : (count_dn_i ? '1 : '0);
  // ">=" so that a period of 0 acts as 1 and a lowered period ends at once.
  assign timeout = enable_i && (ut_cnt_q >= period_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ut_cnt_q   <= CNT_FIRST;
      acc_q      <= '0;
      ut_pos_q   <= '0;
      ut_delta_q <= '0;
    end else if (!enable_i) begin
      ut_cnt_q <= CNT_FIRST;
      acc_q    <= '0;
    end else if (timeout) begin
      // The latched position excludes this cycle's count, so the count
      // starts the next period's delta.
      ut_cnt_q   <= CNT_FIRST;
      acc_q      <= step;
      ut_pos_q   <= pos_i;
      ut_delta_q <= acc_q;
    end else begin
      ut_cnt_q <= ut_cnt_q + 1'b1;
      acc_q    <= acc_q + step;
    end
  end

  assign ut_pos_o   = ut_pos_q;
  assign ut_delta_o = ut_delta_q;
  assign timeout_o  = timeout;

`ifndef SYNTHESIS
  a_count_from_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ut_cnt_q != '0)
  else $error("qei_unit_timer: period counter at 0");

  a_period_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enable_i && !timeout |-> ut_cnt_q < period_i)
  else $error("qei_unit_timer: period overrun");

  a_restart_after_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout |=> ut_cnt_q == CNT_FIRST)
  else $error("qei_unit_timer: counter not restarted");
`endif

endmodule
