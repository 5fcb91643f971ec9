// Level filter of one synchronized pin: a new level passes after LEN
// cycles in a row that differ from the output, so a glitch shorter than
// LEN samples never reaches the command or readback logic.
module brake_filter #(
    parameter int unsigned LEN = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic sample_i,
    output logic level_o
);

  localparam int unsigned LEN_MAX = (1 << brake_pkg::FILT_W) - 1;
  localparam brake_pkg::filt_t LAST = brake_pkg::filt_t'(LEN - 1);

  brake_pkg::filt_t run_q;
  logic             level_q;
  logic             differs;
  logic             passes;

  assign differs = (sample_i != level_q);
  assign passes  = differs && (run_q >= LAST);

  // The run restarts whenever the sample agrees with the output or passes.
  // Each view's filter has a twin in the other channel; keep stops
  // synthesis from merging the two into one flop both would share.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= '0;
      level_q <= 1'b0;
    end else begin
      if (passes) begin
        level_q <= sample_i;
      end
      if (!differs || passes) begin
        run_q <= '0;
      end else begin
        run_q <= run_q + 1'b1;
      end
    end
  end

  assign level_o = level_q;

  // The run counter holds LEN - 1; a length outside its range stops
  // elaboration in every tool, synthesis included.
  if (LEN < 1 || LEN > LEN_MAX) begin : g_len_bad
    $fatal(1, "brake_filter: LEN must be 1 to 15");
  end

`ifndef SYNTHESIS
  // verilog_format: off
  // The run counter never passes the length; the output only takes the sample.
  a_run_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q <= LAST)
  else $error("brake_filter: run counter beyond LEN - 1");

  a_level_follows_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !passes |=> $stable(level_o))
  else $error("brake_filter: output changed without a full run");
  // verilog_format: on
`endif

endmodule
