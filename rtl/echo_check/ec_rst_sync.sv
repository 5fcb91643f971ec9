// echo-check reset synchronizer: asserts asynchronously, releases after
// STAGES rising edges so the release meets recovery and removal at every
// flop of the block. Three chains and a 2-of-3 vote, so one upset in a
// chain flop can neither reset the block nor hold it in reset; the ready
// flag is a second vote of the same chains, so it leaves reset with rst_no.
module ec_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic ready_o
);

  localparam int unsigned COPIES = 3;

  logic [COPIES-1:0][STAGES-1:0] sync_q;
  logic [COPIES-1:0]             chain_out;

  // Each chain: STAGES flops cleared by the raw reset; a one walks in from
  // the bottom after the raw reset is released (the shift drops the top
  // bit, so one stage needs no case of its own). The chains are identical,
  // so synthesis would merge them; keep preserves all three.
  for (genvar c = 0; c < COPIES; c++) begin : gen_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sync_q[c] <= '0;
      end else begin
        sync_q[c] <= STAGES'({sync_q[c], 1'b1});
      end
    end
    assign chain_out[c] = sync_q[c][STAGES-1];
  end

  // Each chain clears at once and then only rises (in silicon one may rise an
  // edge apart), so the vote is monotonic and cannot glitch; a single chain
  // that an upset has moved is outvoted and refills within STAGES edges.
  assign rst_no = (chain_out[0] & chain_out[1]) | (chain_out[1] & chain_out[2])
      | (chain_out[0] & chain_out[2]);

  // The ready flag is data, never a reset: the same vote over the same chain
  // flops (synthesis may share the gate with rst_no, which moves no edge).
  // One synchronizer, so the ready flag and the block reset release at the
  // same edge whatever the skew of rst_ni across the chains' clear pins or a
  // late-resolving first stage; a second synchronizer of the same input
  // would resolve on its own and could release an edge apart.
  assign ready_o = (chain_out[0] & chain_out[1]) | (chain_out[1] & chain_out[2])
      | (chain_out[0] & chain_out[2]);

`ifndef SYNTHESIS
  // Set by the raw reset without waiting for an edge, cleared by the next
  // edge that sees rst_ni high: sampled high at an edge, it tells that the
  // raw reset was low at some time since the previous edge, which sampling
  // rst_ni at the edges alone misses.
  logic rst_low_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_low_seen_q <= 1'b1;
    end else begin
      rst_low_seen_q <= 1'b0;
    end
  end

  initial begin
    a_stages_valid :
    assert (STAGES >= 1)
    else $fatal(1, "ec_rst_sync: STAGES must be at least 1");
  end

  // verilog_format: off
  // Assertion follows the raw reset without waiting for a clock edge, and
  // the release waits for STAGES edges that each saw rst_ni high.
  a_assert_then_hold :
  assert property (@(posedge clk_i)
    !rst_ni |-> !rst_no [* STAGES + 1])
  else $error("ec_rst_sync: rst_no high during or too soon after reset");

  // STAGES edges that saw rst_ni high with no reset since the edge before:
  // the release has reached rst_no.
  a_release_within_stages :
  assert property (@(posedge clk_i)
    (rst_ni && !rst_low_seen_q) [* STAGES] |-> rst_no)
  else $error("ec_rst_sync: rst_no not released after STAGES edges");

  // Once released, rst_no stays high until the raw reset asserts again.
  a_release_holds :
  assert property (@(posedge clk_i)
    rst_no ##1 (rst_ni && !rst_low_seen_q) |-> rst_no)
  else $error("ec_rst_sync: rst_no fell without rst_ni");

  // The ready flag and the block reset are the same vote of the same chains.
  a_ready_is_release :
  assert property (@(posedge clk_i) ready_o == rst_no)
  else $error("ec_rst_sync: ready flag and block reset differ");
  // verilog_format: on
`endif

endmodule
