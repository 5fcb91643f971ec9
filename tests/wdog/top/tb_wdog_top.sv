// Top-level bench of wdog: the block with its default CFG between two
// independent clocks (random ratio, drifting phase, stops and restarts),
// both resets in operation, and the register bus driven by the bench's
// software; responses, irq_o, rst_req_o and the handshake outputs are
// compared with the bench's model on every edge of their domain.
module tb_wdog_top;

  wdog_tb_clk_if clks ();
  wdog_tb_pins_if pins ();

  // The system reset pin: the bench's own reset and the reset controller's
  // (rst_req_o fed back). The bus interface's reset is the registers' raw
  // reset (either pin).
  logic sys_rst_n;
  logic bus_raw_rst_n;
  assign sys_rst_n = clks.bus_rst_n && pins.ctrl_rst_n;
  assign bus_raw_rst_n = sys_rst_n && clks.wd_rst_n;

  cmn_bus_if bus (
      .clk_i (clks.bus_clk),
      .rst_ni(bus_raw_rst_n)
  );

  wdog #(
      .CFG(wdog_top_pkg::TB_CFG)
  ) dut (
      .clk_i    (clks.bus_clk),
      .rst_ni   (sys_rst_n),
      .wdg_clk_i(clks.wd_clk),
      .por_ni   (clks.wd_rst_n),
      .reg_req_i(bus.req),
      .reg_rsp_o(bus.rsp),
      .irq_o    (pins.irq),
      .rst_req_o(pins.rst_req)
  );

  // Handshake outputs of the two crossings (instance and port names of the
  // specification, Interfaces).
  assign pins.cmd_valid = dut.u_cmd_cdc.valid_o;
  assign pins.snap_take = dut.u_snap_cdc.take_o;
  assign pins.snap_new  = dut.u_snap_cdc.new_o;

  wdog_top_pkg::wdog_env env;

  // Upsets of the second counter copy, requested by the environment: the
  // flop takes the flipped value until its next edge.
  logic [23:0] upset_value;

  always @(posedge pins.upset_req) begin
    bit dut_on;
    dut_on = !$test$plusargs("dut_assertions_off");
    // The design's own copy-compare assertions see the upset: they are off
    // until the pair is repaired by the load that follows the violation.
    $assertoff(0, dut);
    upset_value = dut.u_core.u_counter.cnt_inv_q ^ (24'd1 << pins.upset_bit);
    force dut.u_core.u_counter.cnt_inv_q = upset_value;
    #1 release dut.u_core.u_counter.cnt_inv_q;
    repeat (4) @(posedge clks.wd_clk);
    #3;
    if (dut_on) $asserton(0, dut);
  end

  // The model steps at every edge of its domain and at every reset change;
  // the checks run 3 units later (no other event is that close).
  always @(posedge clks.bus_clk) env.on_bus_edge();
  always @(posedge clks.wd_clk) env.on_wd_edge();
  always @(sys_rst_n or clks.wd_rst_n) env.on_resets(sys_rst_n, clks.wd_rst_n);
  always @(posedge clks.bus_clk) begin
    #3;
    env.bus_check();
  end
  always @(posedge clks.wd_clk) begin
    #3;
    env.wd_check();
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    pins.upset_req = 1'b0;
    pins.ctrl_rst_n = 1'b1;
    pins.upset_bit = 0;
    bus.req = '0;
    env = new(clks, bus, pins);
    // Reference watchdog: three times the run's bus cycles at the bus period
    // plus 2 ms, in reference cycles, unless +watchdog= is given.
    begin
      longint unsigned cycles;
      if (!$value$plusargs("cycles=%d", cycles)) cycles = 300000;
      if (!$value$plusargs("watchdog=%d", clks.ref_limit))
        clks.ref_limit = cycles * 3 * 2496 / (2 * clks.REF_HALF) + 20000;
    end
    // From random initial state: both resets fall just after time 0 (a
    // falling edge the asynchronous resets see), the design's assertions
    // judge only after the first release.
    clks.bus_rst_n = 1'b1;
    clks.wd_rst_n  = 1'b1;
    $assertoff(0, dut);
    env.clk.random_ratio();
    // +ratio=H: the watchdog period is H hundredths of a bus period, held
    // for the whole run (the ends of the range, 2 and 20, get runs of
    // their own); jitter and drift stay.
    begin
      int unsigned hundredths;
      if ($value$plusargs("ratio=%d", hundredths)) begin
        env.clk.set_ratio(real'(hundredths) / 100.0, 20);
        env.ratio_hold = 1'b1;
      end
    end
    #2;
    clks.bus_rst_n = 1'b0;
    clks.wd_rst_n  = 1'b0;
    fork
      begin
        repeat (3) @(posedge clks.bus_clk);
        wdog_tb_clk_pkg::to_grid(2);
        clks.bus_rst_n = 1'b1;
      end
      begin
        repeat (3) @(posedge clks.wd_clk);
        wdog_tb_clk_pkg::to_grid(6);
        clks.wd_rst_n = 1'b1;
      end
    join
    env.dut_assertions_on = !$test$plusargs("dut_assertions_off");
    if (env.dut_assertions_on) $asserton(0, dut);
    env.started = 1'b1;
    env.run();
  end

endmodule
