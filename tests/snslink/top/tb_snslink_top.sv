// Top-level bench of snslink: the constrained-random episodes and the
// directed corners (+test=), every pin and bus response compared in every
// cycle with the block model, every frame judged against the sensor model.
module tb_snslink_top;

  logic clk;

  snslink_tb_if pins (.clk_i(clk));
  cmn_bus_if bus (
      .clk_i (clk),
      .rst_ni(pins.rst_n)
  );

  snslink #(
      .CFG(snslink_top_pkg::TB_CFG)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (pins.rst_n),
      .reg_req_i   (bus.req),
      .reg_rsp_o   (bus.rsp),
      .sck_o       (pins.sck),
      .cs_no       (pins.cs_n),
      .mosi_o      (pins.mosi),
      .miso_i      (pins.miso),
      .trig_i      (pins.trig),
      .irq_o       (pins.irq),
      .link_fault_o(pins.link_fault),
      .res_valid_o (pins.res_valid),
      .res_o       (pins.res)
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

  snslink_top_pkg::snslink_env env;

  // An upset of the sampler's period count P (the register behind the
  // sampler's periods_o), asked for by the orphan-frame test: the flop
  // takes the value in the middle of a cycle and keeps it until its next
  // assignment. The design's assertions are off from here until the test
  // has seen the verdict (a_no_orphan_frame is meant to fire on it).
  // (Sequence number 0 is the value set at time 0, no request.)
  always @(pins.upset_seq) begin
    if (pins.upset_seq != 0) begin
      @(negedge clk);
      $assertoff(0, dut);
      force dut.u_sampler.periods_q = pins.upset_periods;
      #1 release dut.u_sampler.periods_q;
      #1 pins.upset_readback = dut.u_sampler.periods_q;
    end
  end

  always @(pins.assert_on_seq) begin
    if (pins.assert_on_seq != 0 && !$test$plusargs("dut_assertions_off")) $asserton(0, dut);
  end

  // The sensor acts and the pins are captured in the middle of each cycle.
  always @(negedge clk) begin
    if (env != null) env.mid_cycle();
  end

  initial begin
    pins.rst_n = 1'b0;
    pins.trig = 1'b0;
    pins.miso = 1'b1;
    pins.upset_seq = 0;
    pins.assert_on_seq = 0;
    pins.upset_periods = '0;
    bus.req = '0;
    env = new(pins, bus);
    env.main();
  end

endmodule
