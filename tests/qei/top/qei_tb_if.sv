// Encoder pins, reset and the two output pins of qei as the top-level bench
// drives and samples them; the register bus has its own interface.
interface qei_tb_if (
    input logic clk_i
);
  logic       rst_n;
  logic [2:0] enc;  // raw {Z, B, A}
  logic       irq;
  logic       cmp;

  clocking cb @(posedge clk_i);
    default input #1step output #1;
    output enc;
    input irq;
    input cmp;
    input rst_n;
  endclocking
endinterface
