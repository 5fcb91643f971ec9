// Pins of brake other than the register bus, as the top-level bench drives
// and samples them: inputs change just after an edge, outputs are sampled
// just before it.
interface brake_tb_if (
    input logic clk_i
);
  logic rst_n;
  logic cmd_a;
  logic cmd_b;
  logic hb;
  logic fb_a;
  logic fb_b;
  logic sw_a;
  logic sw_b;
  logic fault;
  logic irq;

  clocking cb @(posedge clk_i);
    default input #1step output #1;
    output cmd_a;
    output cmd_b;
    output hb;
    output fb_a;
    output fb_b;
    input sw_a;
    input sw_b;
    input fault;
    input irq;
    input rst_n;
  endclocking
endinterface
