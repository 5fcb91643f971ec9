// Watchdog counter pair: the 24-bit down-counter held twice, the second
// copy inverted, each stepping from its own register, compared every cycle.
module wdog_counter #(
    parameter wdog_pkg::cnt_t RESET_VALUE = '1
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           load_i,
    input  wdog_pkg::cnt_t reload_i,
    output wdog_pkg::cnt_t cnt_o,
    output logic           mismatch_o
);

  localparam wdog_pkg::cnt_t CNT_ONE = wdog_pkg::cnt_t'(1);

  wdog_pkg::cnt_t cnt_q;
  wdog_pkg::cnt_t cnt_inv_q;

  // Each copy's next value comes from its own register only: the inverted
  // copy counts up, so an upset in one copy is never copied into the other
  // and shows in the compare until the next load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q     <= RESET_VALUE;
      cnt_inv_q <= ~RESET_VALUE;
    end else if (load_i) begin
      cnt_q     <= reload_i;
      cnt_inv_q <= ~reload_i;
    end else begin
      cnt_q     <= cnt_q - CNT_ONE;
      cnt_inv_q <= cnt_inv_q + CNT_ONE;
    end
  end

  assign cnt_o = cnt_q;
  assign mismatch_o = (cnt_q != ~cnt_inv_q);

`ifndef SYNTHESIS
  // verilog_format: off
  // Without an upset the copies never differ (proved by k-induction); a
  // bench that forces upsets defines WDOG_UPSET to leave this one out.
`ifndef WDOG_UPSET
  a_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mismatch_o)
  else $error("wdog_counter: the counter copies differ");
`endif

  a_load_takes_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |=> cnt_q == $past(reload_i))
  else $error("wdog_counter: load did not take the reload value");

  a_count_steps_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_i |=> cnt_q == $past(cnt_q) - CNT_ONE)
  else $error("wdog_counter: the counter did not step down by one");
  // verilog_format: on
`endif

endmodule
