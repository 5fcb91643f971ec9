// Input conditioning of the encoder lines: the synchronizer wrapper first,
// then per-line inversion and the A/B exchange on the synchronized levels.
module qei_input_cond #(
    parameter qei_pkg::pins_t PIN_IDLE = '0
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  qei_pkg::pins_t pins_i,
    input  qei_pkg::pins_t invert_i,
    input  logic           swap_i,
    output qei_pkg::pins_t cond_o
);

  qei_pkg::pins_t synced;
  qei_pkg::pins_t inverted;

  // The lines are asynchronous: they enter the clock domain here only, one
  // synchronizer per line.
  for (genvar pin = 0; pin < qei_pkg::NUM_PINS; pin++) begin : g_sync
    cmn_sync #(
        .WIDTH      (1),
        .STAGES     (2),
        .RESET_VALUE(PIN_IDLE[pin])
    ) u_sync (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .async_i(pins_i[pin]),
        .sync_o (synced[pin])
    );
  end

  assign inverted = synced ^ invert_i;

  always_comb begin
    cond_o = inverted;
    if (swap_i) begin
      cond_o[qei_pkg::PIN_A] = inverted[qei_pkg::PIN_B];
      cond_o[qei_pkg::PIN_B] = inverted[qei_pkg::PIN_A];
    end
  end

`ifndef SYNTHESIS
  // Edges since reset, saturating once both synchronizer stages hold a
  // sampled pin rather than their reset value.
  localparam int unsigned SYNC_STAGES = 2;
  int unsigned edges_since_reset;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_since_reset <= 0;
    end else if (edges_since_reset < SYNC_STAGES) begin
      edges_since_reset <= edges_since_reset + 1;
    end
  end

  // End to end: each conditioned line is the pin of two edges before,
  // inverted as configured; the index line is never exchanged.
  // verilog_format: off
  a_index_from_pin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    edges_since_reset == SYNC_STAGES |->
      cond_o[qei_pkg::PIN_Z] == ($past(pins_i[qei_pkg::PIN_Z], SYNC_STAGES) ^ invert_i[qei_pkg::PIN_Z]))
  else $error("qei_input_cond: index line is not the pin two edges back");

  a_a_from_pin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    edges_since_reset == SYNC_STAGES |->
      cond_o[qei_pkg::PIN_A] == (swap_i
        ? ($past(pins_i[qei_pkg::PIN_B], SYNC_STAGES) ^ invert_i[qei_pkg::PIN_B])
        : ($past(pins_i[qei_pkg::PIN_A], SYNC_STAGES) ^ invert_i[qei_pkg::PIN_A])))
  else $error("qei_input_cond: line A is not the selected pin two edges back");

  a_b_from_pin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    edges_since_reset == SYNC_STAGES |->
      cond_o[qei_pkg::PIN_B] == (swap_i
        ? ($past(pins_i[qei_pkg::PIN_A], SYNC_STAGES) ^ invert_i[qei_pkg::PIN_A])
        : ($past(pins_i[qei_pkg::PIN_B], SYNC_STAGES) ^ invert_i[qei_pkg::PIN_B])))
  else $error("qei_input_cond: line B is not the selected pin two edges back");
  // verilog_format: on
`endif

endmodule
