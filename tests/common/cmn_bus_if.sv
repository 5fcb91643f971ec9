// Register-bus pins of a companion block as a bench drives and samples them:
// the request is driven and the response sampled through one clocking block.
interface cmn_bus_if (
    input logic clk_i,
    input logic rst_ni
);
  cmn_pkg::reg_req_t req;
  cmn_pkg::reg_rsp_t rsp;

  // Inputs are sampled just before the edge, outputs change just after it,
  // so the bench never races the block's own flops.
  clocking cb @(posedge clk_i);
    default input #1step output #1;
    output req;
    input rsp;
    input rst_ni;
  endclocking

  // A monitor's view: the request the block sampled at this edge as well.
  clocking mon_cb @(posedge clk_i);
    default input #1step;
    input req;
    input rsp;
    input rst_ni;
  endclocking
endinterface
