// Top-level bench of qei: the constrained-random run and the directed
// corners (+test=), every bus response, irq_o and cmp_o compared in every
// cycle with the bench's cycle-accurate model of the block.
module tb_qei;

  logic clk;

  qei_tb_if pins (.clk_i(clk));
  cmn_bus_if bus (
      .clk_i (clk),
      .rst_ni(pins.rst_n)
  );

  qei #(
      .CFG(qei_top_pkg::TB_CFG)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (pins.rst_n),
      .enc_a_i  (pins.enc[0]),
      .enc_b_i  (pins.enc[1]),
      .enc_z_i  (pins.enc[2]),
      .reg_req_i(bus.req),
      .reg_rsp_o(bus.rsp),
      .irq_o    (pins.irq),
      .cmp_o    (pins.cmp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // From random initial state the first edge applies the reset (rst_ni
  // starts low with no falling edge); the design's assertions judge only
  // the cycles after it.
  initial begin
    $assertoff(0, dut);
    @(posedge clk);
    #1;
    // +dut_assertions_off: the bench's own checks alone (used to measure
    // the bench against deliberate test bugs).
    if (!$test$plusargs("dut_assertions_off")) $asserton(0, dut);
  end

  qei_top_pkg::qei_env env;

  initial begin
    pins.rst_n = 1'b0;
    pins.enc = qei_top_pkg::TB_CFG.pin_idle;
    bus.req = '0;
    env = new(pins, bus);
    env.main();
  end

endmodule
