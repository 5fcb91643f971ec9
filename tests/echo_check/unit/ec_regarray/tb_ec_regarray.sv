// Unit bench of ec_regarray: a register-file shape with reset and a
// distinctive reset value, the program-bank shape without reset, and two
// more shapes (three read ports without reset, one read port with reset).
module tb_ec_regarray;

  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int PERIOD = 200;

  localparam int unsigned RF_DEPTH = 24;
  localparam int unsigned RF_WIDTH = 16;
  localparam int unsigned BANK_DEPTH = 64;
  localparam int unsigned BANK_WIDTH = 32;

  // Distinctive reset values: every entry different, none zero.
  function automatic logic [RF_DEPTH-1:0][RF_WIDTH-1:0] make_reset_value(logic [15:0] base);
    logic [RF_DEPTH-1:0][RF_WIDTH-1:0] value;
    for (int entry = 0; entry < RF_DEPTH; entry++) begin
      value[entry] = base ^ 16'(entry * 16'h0931) ^ 16'(entry << 12);
    end
    return value;
  endfunction

  localparam logic [RF_DEPTH-1:0][RF_WIDTH-1:0] RF_RESET_A = make_reset_value(16'hC35A);
  localparam logic [RF_DEPTH-1:0][RF_WIDTH-1:0] RF_RESET_B = make_reset_value(16'h1E87);

  logic clk;
  int   seed;

  ec_tb_clock #(
      .HALF_PERIOD(PERIOD / 2)
  ) u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(WATCHDOG_CYCLES),
      .clk_o           (clk)
  );

  regarray_harness #(
      .DEPTH      (RF_DEPTH),
      .WIDTH      (RF_WIDTH),
      .NUM_READ   (2),
      .HAS_RESET  (1'b1),
      .RESET_VALUE(RF_RESET_A),
      .INSTANCE_ID(0)
  ) u_rf_shape (
      .clk_i (clk),
      .seed_i(seed)
  );

  regarray_harness #(
      .DEPTH      (BANK_DEPTH),
      .WIDTH      (BANK_WIDTH),
      .NUM_READ   (2),
      .HAS_RESET  (1'b0),
      .INSTANCE_ID(1)
  ) u_bank_shape (
      .clk_i (clk),
      .seed_i(seed)
  );

  regarray_harness #(
      .DEPTH      (RF_DEPTH),
      .WIDTH      (RF_WIDTH),
      .NUM_READ   (3),
      .HAS_RESET  (1'b0),
      .INSTANCE_ID(2)
  ) u_three_read (
      .clk_i (clk),
      .seed_i(seed)
  );

  regarray_harness #(
      .DEPTH      (RF_DEPTH),
      .WIDTH      (RF_WIDTH),
      .NUM_READ   (1),
      .HAS_RESET  (1'b1),
      .RESET_VALUE(RF_RESET_B),
      .INSTANCE_ID(3)
  ) u_one_read (
      .clk_i (clk),
      .seed_i(seed)
  );

  // The verdict over the four configurations, each of which must have checked.
  initial begin
    ec_tb_pkg::ec_tb_report results;
    // The harnesses report their own errors; this object only sums them.
    results = new(1);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_ec_regarray: seed %0d", seed);
    wait (u_rf_shape.done && u_bank_shape.done && u_three_read.done && u_one_read.done);
    results.checks = u_rf_shape.results.checks + u_bank_shape.results.checks +
        u_three_read.results.checks + u_one_read.results.checks;
    results.errors = u_rf_shape.results.errors + u_bank_shape.results.errors +
        u_three_read.results.errors + u_one_read.results.errors;
    results.finish($sformatf(", seed %0d", seed),
                   u_rf_shape.results.checks > 0 && u_bank_shape.results.checks > 0 &&
                   u_three_read.results.checks > 0 && u_one_read.results.checks > 0);
  end

endmodule
