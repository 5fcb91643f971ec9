// Pins of snslink besides the register bus, as the benches drive and sample
// them: the monitor clocking block samples every pin just before the edge.
interface snslink_tb_if (
    input logic clk_i
);
  logic                 rst_n;
  logic                 sck;
  logic                 cs_n;
  logic                 mosi;
  logic                 miso;
  logic                 trig;
  logic                 irq;
  logic                 link_fault;
  logic                 res_valid;
  snslink_pkg::result_t res;
  // Upset requests of the top bench (each change of upset_seq asks for one
  // deposit of upset_periods into the sampler's period count; each change of
  // assert_on_seq turns the design's assertions back on) and the value the
  // period count showed after the deposit.
  int unsigned          upset_seq;
  int unsigned          assert_on_seq;
  snslink_pkg::per_t    upset_periods;
  snslink_pkg::per_t    upset_readback;

  clocking mon_cb @(posedge clk_i);
    default input #1step;
    input rst_n, sck, cs_n, mosi, miso, trig, irq, link_fault, res_valid, res;
  endclocking
endinterface
