// Validity checks: assembles the frame word, picks the CRC field and the
// covered bits, forms the verdict in the last-bit cycle (CRC, timeout,
// stuck line, sensor error and warning bits) and counts consecutive bad
// frames up to the sticky link fault.
module snslink_check (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic                    bit_valid_i,
    input  logic                    bit_i,
    input  snslink_pkg::len_t       idx_i,
    input  logic                    last_i,
    input  logic                    timeout_i,
    input  snslink_pkg::len_t       rx_len_i,
    input  logic                    crc_en_i,
    input  snslink_pkg::crc_width_t crc_width_i,
    input  logic                    field_lsb_i,
    input  snslink_pkg::pos_t       crc_pos_i,
    input  snslink_pkg::pos_t       crc_skip_i,
    input  snslink_pkg::crc_t       crc_next_i,
    input  logic                    stuck_en_i,
    input  logic                    err_pol_i,
    input  logic                    warn_pol_i,
    input  snslink_pkg::data_t      err_mask_i,
    input  snslink_pkg::data_t      warn_mask_i,
    input  snslink_pkg::err_cnt_t   err_thr_i,
    input  logic                    link_clr_i,
    output logic                    crc_bit_o,
    output logic                    verdict_o,
    output snslink_pkg::frame_res_t frame_o,
    output snslink_pkg::err_cnt_t   err_cnt_o,
    output logic                    link_fault_o
);

  localparam int unsigned DATA_W = snslink_pkg::DATA_W;
  localparam int unsigned CRC_W = snslink_pkg::CRC_MAX_W;
  localparam int unsigned SUM_W = snslink_pkg::LEN_W + 1;  // positions up to 63 + 16
  localparam snslink_pkg::err_cnt_t ERR_CNT_MAX = '1;
  localparam logic [SUM_W-1:0] SUM_ONE = SUM_W'(1);
  localparam logic [CRC_W:0] MASK_ONE = (CRC_W + 1)'(1);

  snslink_pkg::data_t data_q;
  snslink_pkg::data_t data_d;
  snslink_pkg::crc_t field_q;
  snslink_pkg::crc_t field_d;
  logic ones_q;
  logic ones_d;
  logic zeros_q;
  logic zeros_d;
  snslink_pkg::err_cnt_t err_cnt_q;
  snslink_pkg::err_cnt_t err_cnt_d;
  snslink_pkg::err_cnt_t err_base;
  logic link_q;
  logic link_d;
  logic [SUM_W-1:0] pos;
  logic [SUM_W-1:0] field_lo;
  logic [SUM_W-1:0] field_hi;
  logic in_field;
  logic covered;
  snslink_pkg::crc_t width_mask;
  snslink_pkg::crc_t field_reversed;
  snslink_pkg::crc_t received;
  snslink_pkg::data_t len_mask;
  snslink_pkg::data_t err_level;
  snslink_pkg::data_t warn_level;
  snslink_pkg::res_flags_t flags;
  logic bad;

  // Data bit i sits at position N - 1 - i of the right-aligned word.
  assign pos = SUM_W'(rx_len_i) - SUM_ONE - SUM_W'(idx_i);
  assign field_lo = SUM_W'(crc_pos_i);
  assign field_hi = SUM_W'(crc_pos_i) + SUM_W'(crc_width_i);
  assign in_field = (pos >= field_lo) && (pos < field_hi);
  assign covered = (idx_i >= snslink_pkg::len_t'(crc_skip_i)) && !in_field;
  assign crc_bit_o = bit_valid_i && covered;

  // The word shifts in at bit 0; the field register takes the field's
  // bits in arrival order, so bits above N (never received) stay 0.
  assign data_d = bit_valid_i ? {data_q[DATA_W-2:0], bit_i} : data_q;
  assign field_d = (bit_valid_i && in_field) ? {field_q[CRC_W-2:0], bit_i} : field_q;
  assign ones_d = ones_q && (!bit_valid_i || bit_i);
  assign zeros_d = zeros_q && (!bit_valid_i || !bit_i);

  assign width_mask = snslink_pkg::crc_t'((MASK_ONE << crc_width_i) - MASK_ONE);
  always_comb begin
    for (int unsigned idx = 0; idx < CRC_W; idx++) begin
      field_reversed[idx] = field_d[CRC_W-1-idx];
    end
  end
  assign received = (field_lsb_i ?
      (field_reversed >> (snslink_pkg::crc_width_t'(CRC_W) - crc_width_i)) : field_d) & width_mask;

  // Only the N received positions carry sensor bits.
  assign len_mask = (rx_len_i >= snslink_pkg::len_t'(DATA_W)) ? '1 :
      ((snslink_pkg::data_t'(1) << rx_len_i) - snslink_pkg::data_t'(1));
  assign err_level = err_pol_i ? data_d : ~data_d;
  assign warn_level = warn_pol_i ? data_d : ~data_d;

  always_comb begin
    flags = '0;
    flags.timeout = timeout_i;
    flags.crc_err = !timeout_i && crc_en_i && (received != (crc_next_i & width_mask));
    flags.stuck_hi = !timeout_i && stuck_en_i && ones_d;
    flags.stuck_lo = !timeout_i && stuck_en_i && zeros_d;
    flags.sens_err = !timeout_i && ((err_level & err_mask_i & len_mask) != '0);
    flags.sens_warn = !timeout_i && ((warn_level & warn_mask_i & len_mask) != '0);
    flags.ok = !(flags.timeout || flags.crc_err || flags.stuck_hi || flags.stuck_lo ||
                 flags.sens_err);
  end
  assign bad = !flags.ok;

  assign verdict_o = last_i;
  // A timed-out frame carries no data (an orphaned frame may hold a part).
  assign frame_o = '{data: timeout_i ? '0 : data_d, crc: crc_next_i, flags: flags};

  // Consecutive bad frames: a clear restarts the count, a bad frame in the
  // same cycle counts from there and its set of the link fault wins.
  assign err_base = link_clr_i ? '0 : err_cnt_q;
  always_comb begin
    err_cnt_d = err_base;
    if (last_i) begin
      if (bad) begin
        err_cnt_d = (err_base == ERR_CNT_MAX) ? ERR_CNT_MAX : err_base + snslink_pkg::err_cnt_t'(1);
      end else begin
        err_cnt_d = '0;
      end
    end
  end
  assign link_d = (link_q && !link_clr_i) || (last_i && bad && (err_cnt_d >= err_thr_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q    <= '0;
      field_q   <= '0;
      ones_q    <= 1'b1;
      zeros_q   <= 1'b1;
      err_cnt_q <= '0;
      link_q    <= 1'b0;
    end else begin
      if (start_i) begin
        data_q  <= '0;
        field_q <= '0;
        ones_q  <= 1'b1;
        zeros_q <= 1'b1;
      end else begin
        data_q  <= data_d;
        field_q <= field_d;
        ones_q  <= ones_d;
        zeros_q <= zeros_d;
      end
      err_cnt_q <= err_cnt_d;
      link_q    <= link_d;
    end
  end

  assign err_cnt_o    = err_cnt_q;
  assign link_fault_o = link_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // A good frame restarts the count; the count only moves at a verdict or
  // a clear.
  a_good_frame_clears_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_i && !bad |=> err_cnt_q == '0)
  else $error("snslink_check: good frame did not restart the error count");

  a_count_moves_at_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !last_i && !link_clr_i |=> $stable(err_cnt_q))
  else $error("snslink_check: error count changed without a verdict");

  // The link fault falls only by a clear.
  a_link_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    link_q && !link_clr_i |=> link_q)
  else $error("snslink_check: link fault fell without a clear");

  // The link fault rises only at a bad verdict.
  a_link_rises_at_bad_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !link_q && !(last_i && bad) |=> !link_q)
  else $error("snslink_check: link fault rose without a bad frame");
  // verilog_format: on
`endif

endmodule
