// Single-bit upset campaign of brake (the campaign itself is in
// brake_upset_pkg): the block with its pins and bus, the clock and the
// cycle watchdog. Every flop of the block is reached by VPI by name.
module tb_brake_upset;

  localparam longint unsigned WATCHDOG_CYCLES = 60_000_000;

  logic clk;

  brake_tb_if pins (.clk_i(clk));
  cmn_bus_if bus (
      .clk_i (clk),
      .rst_ni(pins.rst_n)
  );

  brake #(
      .CFG(brake_top_pkg::TB_CFG)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (pins.rst_n),
      .reg_req_i(bus.req),
      .reg_rsp_o(bus.rsp),
      .cmd_a_i  (pins.cmd_a),
      .cmd_b_i  (pins.cmd_b),
      .hb_i     (pins.hb),
      .fb_a_i   (pins.fb_a),
      .fb_b_i   (pins.fb_b),
      .sw_a_o   (pins.sw_a),
      .sw_b_o   (pins.sw_b),
      .fault_o  (pins.fault),
      .irq_o    (pins.irq)
  );

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  brake_upset_pkg::brake_upset_campaign campaign;

  initial begin
    campaign = new(pins, bus);
    campaign.main();
  end

endmodule
