// Bench clock and cycle watchdog: the clock starts low and runs once run_i
// is high; the rising edge numbered watchdog_limit_i (or +watchdog=N) ends
// the run with TEST FAILED, so a hung bench cannot pass.
module ec_tb_clock #(
    parameter int HALF_PERIOD = 5
) (
    input  logic        run_i,
    input  int unsigned watchdog_limit_i,
    output logic        clk_o
);

  // Low from time 0 with no edge at time 0: a process that waits for the
  // first falling edge sees the one that ends the first cycle.
  logic clk = 1'b0;
  assign clk_o = clk;

  // Rising edges so far: the cycle that an error line names.
  int unsigned cycle_count;
  int unsigned limit_override;
  bit has_override;

  initial begin
    if (!run_i) @(posedge run_i);
    forever begin
      #HALF_PERIOD clk = 1'b1;
      #HALF_PERIOD clk = 1'b0;
    end
  end

  initial begin
    cycle_count  = 0;
    has_override = $value$plusargs("watchdog=%d", limit_override);
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count + 1 >= (has_override ? limit_override : watchdog_limit_i)) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle_count + 1);
      $fatal(1, "watchdog");
    end
  end

endmodule
