// Top-level bench of brake: the constrained-random rounds and the directed
// corners (+test=), every output compared in every cycle with the bench's
// cycle model of the block, the feedback pins driven by the coil-and-switch
// model, and the checks of every cycle (no release without both commands,
// fault to switches off).
module tb_brake_top;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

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

  // The power-on reset falls at time 3 (before the first edge); the
  // design's assertions judge the cycles after the first edge.
  initial begin
    $assertoff(0, dut);
    @(posedge clk);
    #1;
    if (!$test$plusargs("dut_assertions_off")) $asserton(0, dut);
  end

  brake_top_pkg::brake_tests env;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    pins.rst_n = 1'b1;
    pins.cmd_a = 1'b0;
    pins.cmd_b = 1'b0;
    pins.hb = 1'b0;
    pins.fb_a = 1'b0;
    pins.fb_b = 1'b0;
    bus.req = '0;
    env = new(pins, bus, "power-on");
    env.main();
  end

endmodule
