// Bit-serial CRC: one step of the shift register per presented bit, most
// significant end first; width 3 to 16, any polynomial, initial value,
// final XOR and output reflection. Outputs the final value of the message
// including this cycle's bit (the value so far in a cycle without a bit).
module snslink_crc (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  load_i,
    input  logic                  bit_valid_i,
    input  logic                  bit_i,
    input  snslink_pkg::crc_par_t par_i,
    output snslink_pkg::crc_t     crc_next_o
);

  localparam int unsigned CRC_W = snslink_pkg::CRC_MAX_W;
  localparam int unsigned IDX_W = $clog2(CRC_W);
  localparam logic [CRC_W:0] MASK_ONE = (CRC_W + 1)'(1);

  snslink_pkg::crc_t mask;
  snslink_pkg::crc_t poly;
  snslink_pkg::crc_t start;
  snslink_pkg::crc_t stepped;
  snslink_pkg::crc_t state_q;
  snslink_pkg::crc_t state_d;
  logic feedback;
  logic [IDX_W-1:0] top_idx;

  // Mask of the width's low bits, formed one bit wider than the register
  // so that the shift by a width of 16 never overflows.
  assign mask = snslink_pkg::crc_t'((MASK_ONE << par_i.width) - MASK_ONE);
  assign poly = par_i.poly & mask;

  // A load restarts the message from INIT; a bit in the same cycle is its
  // first bit.
  assign start = load_i ? (par_i.init & mask) : state_q;
  assign top_idx = IDX_W'(par_i.width - snslink_pkg::crc_width_t'(1));
  assign feedback = start[top_idx] ^ bit_i;
  assign stepped = ((start << 1) & mask) ^ (feedback ? poly : '0);
  assign state_d = bit_valid_i ? stepped : start;

  // Final value: the register reflected over the width (a full reversal,
  // then the unused low bits shifted out), then the final XOR.
  function automatic snslink_pkg::crc_t finalize(
      snslink_pkg::crc_t value, logic refout, snslink_pkg::crc_t xorout,
      snslink_pkg::crc_width_t width, snslink_pkg::crc_t width_mask);
    snslink_pkg::crc_t reversed;
    snslink_pkg::crc_t out_value;
    for (int unsigned idx = 0; idx < CRC_W; idx++) begin
      reversed[idx] = value[CRC_W-1-idx];
    end
    out_value = refout ? (reversed >> (snslink_pkg::crc_width_t'(CRC_W) - width)) : value;
    return (out_value ^ xorout) & width_mask;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else begin
      state_q <= state_d;
    end
  end

  assign crc_next_o = finalize(state_d, par_i.refout, par_i.xorout, par_i.width, mask);

`ifndef SYNTHESIS
  // verilog_format: off
  // After a load with an unchanged width, no bit above the width is set.
  a_state_within_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(load_i) && $stable(par_i.width) |-> (state_q & ~mask) == '0)
  else $error("snslink_crc: register bit above the width after a load");

  // Without a load or a bit the register holds.
  a_hold_without_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_i && !bit_valid_i |=> $stable(state_q))
  else $error("snslink_crc: register changed without a bit");
  // verilog_format: on
`endif

endmodule
