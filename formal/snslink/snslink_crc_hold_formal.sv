// Proof harness of snslink_crc for gaps: with free inputs in every cycle,
// a cycle with neither a load nor a bit leaves the CRC unchanged, so a
// message with gaps between its bits has the CRC of the same bits without
// them (the equivalence proofs feed one bit a cycle).
module snslink_crc_hold_formal (
    input logic                  clk_i,
    input logic                  load_i,
    input logic                  bit_valid_i,
    input logic                  bit_i,
    input snslink_pkg::crc_par_t par_i
);

  snslink_pkg::crc_t crc_next;
  snslink_pkg::crc_t crc_prev_q;
  snslink_pkg::crc_par_t par_prev_q;
  logic idle_prev_q;
  logic past_valid_q = 1'b0;

  snslink_crc u_dut (
      .clk_i      (clk_i),
      .rst_ni     (1'b1),
      .load_i     (load_i),
      .bit_valid_i(bit_valid_i),
      .bit_i      (bit_i),
      .par_i      (par_i),
      .crc_next_o (crc_next)
  );

  // The value after the previous cycle, and whether that cycle was idle.
  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    crc_prev_q   <= crc_next;
    par_prev_q   <= par_i;
    idle_prev_q  <= !load_i && !bit_valid_i;
  end

  // An idle cycle with unchanged parameters shows the value of the cycle
  // before it; holds in every reachable state (k-induction).
  always_comb begin
    if (past_valid_q && idle_prev_q && !load_i && !bit_valid_i && par_i == par_prev_q) begin
      a_idle_holds : assert (crc_next == crc_prev_q);
    end
  end

endmodule
