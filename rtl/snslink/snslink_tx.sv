// Transmitter: the command word, most significant bit first, then its CRC
// (computed bit-serially as the command bits go out) on the MOSI flop, one
// bit per slot; 0 past the sequence and outside frames.
module snslink_tx (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  load_i,
    input  logic                  next_i,
    input  logic                  clear_i,
    input  snslink_pkg::reg_t     cmd_i,
    input  snslink_pkg::tx_len_t  tx_len_i,
    input  logic                  txcrc_en_i,
    input  snslink_pkg::crc_par_t par_i,
    input  logic                  field_lsb_i,
    output logic                  mosi_o
);

  localparam int unsigned CMD_W = snslink_pkg::TX_LEN_MAX;
  localparam int unsigned CRC_W = snslink_pkg::CRC_MAX_W;
  localparam int unsigned LEFT_W = snslink_pkg::TX_LEN_W;
  localparam logic [LEFT_W-1:0] LEFT_ONE = LEFT_W'(1);

  logic [CMD_W-1:0] shift_q;
  logic [CMD_W-1:0] shift_d;
  logic [LEFT_W-1:0] cmd_left_q;
  logic [LEFT_W-1:0] cmd_left_d;
  logic [LEFT_W-1:0] crc_left_q;
  logic [LEFT_W-1:0] crc_left_d;
  logic crc_pending_q;
  logic crc_pending_d;
  logic mosi_q;
  logic mosi_d;
  logic [CMD_W-1:0] cmd_aligned;
  logic has_cmd;
  logic crc_load;
  logic crc_bit_valid;
  logic crc_bit;
  snslink_pkg::crc_t crc_value;
  snslink_pkg::crc_t crc_reversed;
  snslink_pkg::crc_t crc_aligned;

  // The command's first bit at the top of the shifter.
  assign has_cmd = (tx_len_i != '0);
  assign cmd_aligned = has_cmd ? (cmd_i << (CMD_W - 32'(tx_len_i))) : '0;

  // The CRC field, first bit to send at the top: MSB first, or the bits
  // reversed for LSB first.
  always_comb begin
    for (int unsigned idx = 0; idx < CRC_W; idx++) begin
      crc_reversed[idx] = crc_value[CRC_W-1-idx];
    end
  end
  assign crc_aligned = field_lsb_i ? crc_reversed :
      (crc_value << (snslink_pkg::crc_width_t'(CRC_W) - par_i.width));

  always_comb begin
    shift_d       = shift_q;
    cmd_left_d    = cmd_left_q;
    crc_left_d    = crc_left_q;
    crc_pending_d = crc_pending_q;
    mosi_d        = mosi_q;
    if (load_i) begin
      // Slot 0 shows from the CS fall; the CRC takes the first bit now.
      mosi_d        = cmd_aligned[CMD_W-1];
      shift_d       = cmd_aligned << 1;
      cmd_left_d    = has_cmd ? (LEFT_W'(tx_len_i) - LEFT_ONE) : '0;
      crc_left_d    = (txcrc_en_i && has_cmd) ? LEFT_W'(par_i.width) : '0;
      crc_pending_d = txcrc_en_i && has_cmd;
    end else if (clear_i) begin
      mosi_d        = 1'b0;
      cmd_left_d    = '0;
      crc_left_d    = '0;
      crc_pending_d = 1'b0;
    end else if (next_i) begin
      if (cmd_left_q != '0) begin
        mosi_d     = shift_q[CMD_W-1];
        shift_d    = shift_q << 1;
        cmd_left_d = cmd_left_q - LEFT_ONE;
      end else if (crc_pending_q) begin
        // Every command bit is in the CRC register by now (the last one
        // entered at the previous slot, at least three clocks ago).
        mosi_d        = crc_aligned[CRC_W-1];
        shift_d       = {crc_aligned << 1, {(CMD_W - CRC_W) {1'b0}}};
        crc_left_d    = crc_left_q - LEFT_ONE;
        crc_pending_d = 1'b0;
      end else if (crc_left_q != '0) begin
        mosi_d     = shift_q[CMD_W-1];
        shift_d    = shift_q << 1;
        crc_left_d = crc_left_q - LEFT_ONE;
      end else begin
        mosi_d = 1'b0;
      end
    end
  end

  // The CRC takes each command bit as it is loaded into the MOSI flop; it
  // restarts from INIT with the first bit at the accept.
  assign crc_load = load_i;
  assign crc_bit_valid = load_i ? has_cmd : (!clear_i && next_i && (cmd_left_q != '0));
  assign crc_bit = load_i ? cmd_aligned[CMD_W-1] : shift_q[CMD_W-1];

  snslink_crc u_crc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (crc_load),
      .bit_valid_i(crc_bit_valid),
      .bit_i      (crc_bit),
      .par_i      (par_i),
      .crc_next_o (crc_value)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q       <= '0;
      cmd_left_q    <= '0;
      crc_left_q    <= '0;
      crc_pending_q <= 1'b0;
      mosi_q        <= 1'b0;
    end else begin
      shift_q       <= shift_d;
      cmd_left_q    <= cmd_left_d;
      crc_left_q    <= crc_left_d;
      crc_pending_q <= crc_pending_d;
      mosi_q        <= mosi_d;
    end
  end

  assign mosi_o = mosi_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // The CRC is sent only after the command word, and only once.
  a_crc_after_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    crc_pending_q |-> crc_left_q != '0)
  else $error("snslink_tx: CRC pending with no CRC bit to send");

  // MOSI is 0 after a clear.
  a_zero_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i && !load_i |=> !mosi_q)
  else $error("snslink_tx: MOSI not 0 after the last slot");
  // verilog_format: on
`endif

endmodule
