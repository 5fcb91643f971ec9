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
  // Index is never exchanged; inversion and swap only permute and flip.
  a_index_not_swapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cond_o[qei_pkg::PIN_Z] == inverted[qei_pkg::PIN_Z])
  else $error("qei_input_cond: index line altered by the swap");

  a_swap_permutes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (cond_o[qei_pkg::PIN_A] ^ cond_o[qei_pkg::PIN_B]) ==
                   (inverted[qei_pkg::PIN_A] ^ inverted[qei_pkg::PIN_B]))
  else $error("qei_input_cond: swap is not a permutation of A and B");
`endif

endmodule
