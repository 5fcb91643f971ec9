// Synchronizer wrapper: every asynchronous pin of a companion block enters
// its clock domain here and nowhere else. STAGES flops per bit, reset to
// RESET_VALUE so that a pin's idle level holds while the block is in reset.
module cmn_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] async_i,
    output logic [WIDTH-1:0] sync_o
);

  logic [STAGES-1:0][WIDTH-1:0] stage_q;

  // Each user keeps its own stages: a block that synchronizes one pin twice
  // (one copy per redundant channel) must not have them merged into one.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        stage_q[stage] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= async_i;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign sync_o = stage_q[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    a_two_stages_at_least :
    assert (STAGES >= 2)
    else $fatal(1, "cmn_sync: STAGES must be at least 2 for metastability settling");
  end
`endif

endmodule
