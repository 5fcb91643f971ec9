// Cycle watchdog for benches without a bus: after LIMIT rising edges (or
// +watchdog=N) the run ends with TEST FAILED, so a hung bench cannot pass.
module cmn_tb_watchdog #(
    parameter longint unsigned LIMIT = 1000000
) (
    input logic clk_i
);
  longint unsigned limit_used;
  longint unsigned count;

  initial begin
    limit_used = LIMIT;
    void'($value$plusargs("watchdog=%d", limit_used));
    count = 0;
  end

  always @(posedge clk_i) begin
    count <= count + 1;
    if (count + 1 >= limit_used) begin
      $display("TEST FAILED: watchdog after %0d cycles", count + 1);
      $fatal(1, "watchdog");
    end
  end
endmodule
