// Reset synchronizer of a companion block's clock domain: asserts with
// rst_ni at once, releases after STAGES rising edges that see rst_ni high,
// so the release meets recovery and removal at every flop of the domain.
module cmn_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] chain_q;

  // A one walks in from the bottom after the raw reset is released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= STAGES'({chain_q, 1'b1});
    end
  end

  assign rst_no = chain_q[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    a_two_stages_at_least :
    assert (STAGES >= 2)
    else $fatal(1, "cmn_rst_sync: STAGES must be at least 2 for metastability settling");
  end

  // Set by the raw reset without waiting for an edge, cleared by the next
  // edge that sees rst_ni high: sampled high at an edge, it tells that the
  // raw reset was low at some time since the previous edge, which a
  // disable iff evaluated only at the edges (as the simulator does) misses.
  logic rst_low_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_low_seen_q <= 1'b1;
    end else begin
      rst_low_seen_q <= 1'b0;
    end
  end

  // verilog_format: off
  // Once released, the synchronized reset holds until the raw reset asserts
  // again, however short the raw reset and wherever it falls between edges.
  a_release_holds :
  assert property (@(posedge clk_i)
    rst_no ##1 (rst_ni && !rst_low_seen_q) |-> rst_no)
  else $error("cmn_rst_sync: rst_no fell without rst_ni");
  // verilog_format: on
`endif

endmodule
