// snslink register block: decodes the register bus, holds the configuration
// (frame registers locked while a frame owns them), clamps, status (write
// one to clear), interrupt, result reads; answers one cycle later.
module snslink_regs #(
    parameter snslink_pkg::snslink_cfg_t CFG = snslink_pkg::SNSLINK_CFG_DEFAULT,
    parameter type reg_req_t = cmn_pkg::reg_req_t,
    parameter type reg_rsp_t = cmn_pkg::reg_rsp_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  reg_req_t                req_i,
    output reg_rsp_t                rsp_o,
    // lock and state
    input  logic                    busy_i,
    input  logic                    accept_i,
    input  snslink_pkg::err_cnt_t   err_cnt_i,
    input  logic                    link_i,
    // status sources
    input  logic                    verdict_i,
    input  snslink_pkg::res_flags_t flags_i,
    input  logic                    miss_i,
    // results
    input  snslink_pkg::fcnt_t      latest_count_i,
    input  snslink_pkg::res_flags_t latest_flags_i,
    input  snslink_pkg::data_t      snap_data_i,
    input  snslink_pkg::crc_t       snap_crc_i,
    input  snslink_pkg::fcnt_t      snap_count_i,
    input  logic                    new_i,
    output logic                    snap_o,
    // configuration
    output snslink_pkg::ctrl_t      ctrl_o,
    output snslink_pkg::tmr_t       period_o,
    output snslink_pkg::format_t    format_o,
    output snslink_pkg::div_t       sck_div_o,
    output snslink_pkg::cs_timing_t cs_time_o,
    output snslink_pkg::frame_fmt_t frame_o,
    output snslink_pkg::reg_t       tx_cmd_o,
    output snslink_pkg::crc_par_t   crc_par_o,
    output snslink_pkg::crc_cfg_t   crc_cfg_o,
    output snslink_pkg::crc_par_t   txcrc_par_o,
    output logic                    txcrc_field_lsb_o,
    output snslink_pkg::data_t      err_mask_o,
    output snslink_pkg::data_t      warn_mask_o,
    output snslink_pkg::err_cnt_t   err_thr_o,
    // commands
    output logic                    start_cmd_o,
    output logic                    link_clr_o,
    output logic                    irq_o
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned REG_W = snslink_pkg::REG_W;
  localparam snslink_pkg::div_t DIV_MIN = snslink_pkg::div_t'(CFG.sck_div_min);
  localparam snslink_pkg::err_cnt_t THR_MAX = snslink_pkg::err_cnt_t'(CFG.err_thr_max);
  localparam snslink_pkg::div_t DIV_RESET = snslink_pkg::clamp_div(
      snslink_pkg::div_t'(CFG.sck_div_reset), DIV_MIN
  );
  localparam snslink_pkg::err_cnt_t THR_RESET = snslink_pkg::clamp_thr(
      snslink_pkg::err_cnt_t'(CFG.err_thr_reset), THR_MAX
  );
  localparam snslink_pkg::reg_t ID_VALUE = {snslink_pkg::ID_TAG, 8'h00, snslink_pkg::ID_VERSION};
  localparam snslink_pkg::reg_t MISS_MAX = snslink_pkg::reg_t'({snslink_pkg::MISS_W{1'b1}});
  localparam snslink_pkg::frame_fmt_t FRAME_RESET = '{
      rx_len: snslink_pkg::RX_LEN_RESET,
      default: '0
  };
  localparam snslink_pkg::crc_cfg_t CRC_CFG_RESET = '{
      width: snslink_pkg::CRC_WIDTH_RESET,
      default: '0
  };
  localparam snslink_pkg::crc_cfg_t TXCRC_CFG_RESET = '{
      width: snslink_pkg::TXCRC_WIDTH_RESET,
      default: '0
  };
  // The status bits stored here; LINK_FAULT is the check unit's flop.
  localparam snslink_pkg::reg_t STATUS_STORED =
      snslink_pkg::STATUS_MASK & ~(snslink_pkg::reg_t'(1) << snslink_pkg::ST_LINK_FAULT);

  // -------------------------------------------------------------------------
  // Decode
  // -------------------------------------------------------------------------
  snslink_pkg::reg_addr_t word_addr;
  logic sel_id;
  logic sel_ctrl;
  logic sel_cmd;
  logic sel_status;
  logic sel_irq_en;
  logic sel_state;
  logic sel_period;
  logic sel_miss;
  logic sel_format;
  logic sel_sck;
  logic sel_cs_time;
  logic sel_frame;
  logic sel_tx_cmd;
  logic sel_crc_cfg;
  logic sel_crc_poly;
  logic sel_crc_init;
  logic sel_crc_xorout;
  logic sel_txcrc_cfg;
  logic sel_txcrc_poly;
  logic sel_txcrc_init;
  logic sel_txcrc_xorout;
  logic sel_err_lo;
  logic sel_err_hi;
  logic sel_warn_lo;
  logic sel_warn_hi;
  logic sel_err_thr;
  logic sel_res_stat;
  logic sel_res_lo;
  logic sel_res_hi;
  logic sel_res_crc;
  logic mapped;
  logic read_only;
  logic lockable;
  logic locked;
  logic bad_access;
  logic do_write;
  logic do_read;
  snslink_pkg::reg_t wdata;
  cmn_pkg::bus_strb_t wstrb;
  snslink_pkg::reg_t strobe_bits;
  snslink_pkg::reg_t ones_written;

  assign word_addr = {req_i.addr[cmn_pkg::BUS_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};

  assign sel_id = (word_addr == snslink_pkg::REG_ID);
  assign sel_ctrl = (word_addr == snslink_pkg::REG_CTRL);
  assign sel_cmd = (word_addr == snslink_pkg::REG_CMD);
  assign sel_status = (word_addr == snslink_pkg::REG_STATUS);
  assign sel_irq_en = (word_addr == snslink_pkg::REG_IRQ_EN);
  assign sel_state = (word_addr == snslink_pkg::REG_STATE);
  assign sel_period = (word_addr == snslink_pkg::REG_PERIOD);
  assign sel_miss = (word_addr == snslink_pkg::REG_MISS_CNT);
  assign sel_format = (word_addr == snslink_pkg::REG_FORMAT);
  assign sel_sck = (word_addr == snslink_pkg::REG_SCK);
  assign sel_cs_time = (word_addr == snslink_pkg::REG_CS_TIME);
  assign sel_frame = (word_addr == snslink_pkg::REG_FRAME);
  assign sel_tx_cmd = (word_addr == snslink_pkg::REG_TX_CMD);
  assign sel_crc_cfg = (word_addr == snslink_pkg::REG_CRC_CFG);
  assign sel_crc_poly = (word_addr == snslink_pkg::REG_CRC_POLY);
  assign sel_crc_init = (word_addr == snslink_pkg::REG_CRC_INIT);
  assign sel_crc_xorout = (word_addr == snslink_pkg::REG_CRC_XOROUT);
  assign sel_txcrc_cfg = (word_addr == snslink_pkg::REG_TXCRC_CFG);
  assign sel_txcrc_poly = (word_addr == snslink_pkg::REG_TXCRC_POLY);
  assign sel_txcrc_init = (word_addr == snslink_pkg::REG_TXCRC_INIT);
  assign sel_txcrc_xorout = (word_addr == snslink_pkg::REG_TXCRC_XOROUT);
  assign sel_err_lo = (word_addr == snslink_pkg::REG_ERR_MASK_LO);
  assign sel_err_hi = (word_addr == snslink_pkg::REG_ERR_MASK_HI);
  assign sel_warn_lo = (word_addr == snslink_pkg::REG_WARN_MASK_LO);
  assign sel_warn_hi = (word_addr == snslink_pkg::REG_WARN_MASK_HI);
  assign sel_err_thr = (word_addr == snslink_pkg::REG_ERR_THR);
  assign sel_res_stat = (word_addr == snslink_pkg::REG_RES_STAT);
  assign sel_res_lo = (word_addr == snslink_pkg::REG_RES_DATA_LO);
  assign sel_res_hi = (word_addr == snslink_pkg::REG_RES_DATA_HI);
  assign sel_res_crc = (word_addr == snslink_pkg::REG_RES_CRC);

  assign read_only = sel_id || sel_state || sel_res_stat || sel_res_lo || sel_res_hi || sel_res_crc;
  assign lockable = sel_format || sel_sck || sel_cs_time || sel_frame || sel_crc_cfg ||
      sel_crc_poly || sel_crc_init || sel_crc_xorout || sel_txcrc_cfg || sel_txcrc_poly ||
      sel_txcrc_init || sel_txcrc_xorout || sel_err_lo || sel_err_hi || sel_warn_lo ||
      sel_warn_hi || sel_err_thr;
  assign mapped = read_only || lockable || sel_ctrl || sel_cmd || sel_status || sel_irq_en ||
      sel_period || sel_miss || sel_tx_cmd;
  // A frame owns its configuration from the cycle of its accept.
  assign locked = busy_i || accept_i;
  assign bad_access = req_i.valid &&
      (!mapped || (req_i.write && (read_only || (lockable && locked))));
  assign do_write = req_i.valid && req_i.write && !bad_access;
  assign do_read = req_i.valid && !req_i.write && !bad_access;

  assign wdata = req_i.wdata;
  assign wstrb = req_i.wstrb;
  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < cmn_pkg::BUS_STRB_W; byte_idx++) begin
      strobe_bits[byte_idx*BYTE_W+:BYTE_W] = {BYTE_W{wstrb[byte_idx]}};
    end
  end
  assign ones_written = wdata & strobe_bits;

  function automatic snslink_pkg::reg_t merge(snslink_pkg::reg_t current,
                                              snslink_pkg::reg_t new_data,
                                              cmn_pkg::bus_strb_t strobes, snslink_pkg::reg_t mask);
    return cmn_pkg::apply_strobes(current, new_data, strobes) & mask;
  endfunction

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  snslink_pkg::ctrl_t ctrl_q;
  snslink_pkg::reg_t irq_en_q;
  snslink_pkg::tmr_t period_q;
  snslink_pkg::miss_t miss_q;
  snslink_pkg::format_t format_q;
  snslink_pkg::div_t sck_div_q;
  snslink_pkg::cs_timing_t cs_time_q;
  snslink_pkg::frame_fmt_t frame_q;
  snslink_pkg::reg_t tx_cmd_q;
  snslink_pkg::crc_cfg_t crc_cfg_q;
  snslink_pkg::crc_t crc_poly_q;
  snslink_pkg::crc_t crc_init_q;
  snslink_pkg::crc_t crc_xorout_q;
  snslink_pkg::crc_cfg_t txcrc_cfg_q;
  snslink_pkg::crc_t txcrc_poly_q;
  snslink_pkg::crc_t txcrc_init_q;
  snslink_pkg::crc_t txcrc_xorout_q;
  snslink_pkg::data_t err_mask_q;
  snslink_pkg::data_t warn_mask_q;
  snslink_pkg::err_cnt_t err_thr_q;
  snslink_pkg::reg_t status_q;
  snslink_pkg::reg_t status_set;
  snslink_pkg::reg_t status_clr;
  snslink_pkg::reg_t status_view;
  logic irq_q;

  // Merged and clamped write values of the registers with a range.
  snslink_pkg::frame_fmt_t frame_merged;
  snslink_pkg::frame_fmt_t frame_clamped;
  snslink_pkg::crc_cfg_t crc_cfg_merged;
  snslink_pkg::crc_cfg_t txcrc_cfg_merged;
  snslink_pkg::crc_cfg_t crc_cfg_clamped;
  snslink_pkg::crc_cfg_t txcrc_cfg_clamped;

  assign frame_merged = snslink_pkg::frame_fmt_t'(merge(
      frame_q, wdata, wstrb, snslink_pkg::FRAME_WMASK
  ));
  always_comb begin
    frame_clamped        = frame_merged;
    frame_clamped.rx_len = snslink_pkg::clamp_rx_len(frame_merged.rx_len);
    frame_clamped.tx_len = snslink_pkg::clamp_tx_len(frame_merged.tx_len);
  end
  assign crc_cfg_merged = snslink_pkg::crc_cfg_t'(merge(
      crc_cfg_q, wdata, wstrb, snslink_pkg::CRC_CFG_WMASK
  ));
  assign txcrc_cfg_merged = snslink_pkg::crc_cfg_t'(merge(
      txcrc_cfg_q, wdata, wstrb, snslink_pkg::TXCRC_CFG_WMASK
  ));
  always_comb begin
    crc_cfg_clamped         = crc_cfg_merged;
    crc_cfg_clamped.width   = snslink_pkg::clamp_crc_width(crc_cfg_merged.width);
    txcrc_cfg_clamped       = txcrc_cfg_merged;
    txcrc_cfg_clamped.width = snslink_pkg::clamp_crc_width(txcrc_cfg_merged.width);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q         <= '0;
      irq_en_q       <= '0;
      period_q       <= '0;
      format_q       <= '0;
      sck_div_q      <= DIV_RESET;
      cs_time_q      <= '0;
      frame_q        <= FRAME_RESET;
      tx_cmd_q       <= '0;
      crc_cfg_q      <= CRC_CFG_RESET;
      crc_poly_q     <= snslink_pkg::CRC_POLY_RESET;
      crc_init_q     <= '0;
      crc_xorout_q   <= snslink_pkg::CRC_XOROUT_RESET;
      txcrc_cfg_q    <= TXCRC_CFG_RESET;
      txcrc_poly_q   <= snslink_pkg::TXCRC_POLY_RESET;
      txcrc_init_q   <= '0;
      txcrc_xorout_q <= '0;
      err_mask_q     <= '0;
      warn_mask_q    <= '0;
      err_thr_q      <= THR_RESET;
    end else if (do_write) begin
      if (sel_ctrl) begin
        ctrl_q <= snslink_pkg::ctrl_t'(merge(ctrl_q, wdata, wstrb, snslink_pkg::CTRL_WMASK));
      end
      if (sel_irq_en) begin
        irq_en_q <= merge(irq_en_q, wdata, wstrb, snslink_pkg::STATUS_MASK);
      end
      if (sel_period) begin
        period_q <=
            snslink_pkg::tmr_t'(merge(REG_W'(period_q), wdata, wstrb, snslink_pkg::PERIOD_WMASK));
      end
      if (sel_format) begin
        format_q <=
            snslink_pkg::format_t'(merge(format_q, wdata, wstrb, snslink_pkg::FORMAT_WMASK));
      end
      if (sel_sck) begin
        sck_div_q <= snslink_pkg::clamp_div(
            snslink_pkg::div_t'(merge(
                REG_W'(sck_div_q), wdata, wstrb, snslink_pkg::SCK_WMASK
            )),
            DIV_MIN
        );
      end
      if (sel_cs_time) begin
        cs_time_q <=
            snslink_pkg::cs_timing_t'(merge(cs_time_q, wdata, wstrb, snslink_pkg::CS_TIME_WMASK));
      end
      if (sel_frame) begin
        frame_q <= frame_clamped;
      end
      if (sel_tx_cmd) begin
        tx_cmd_q <= merge(tx_cmd_q, wdata, wstrb, '1);
      end
      if (sel_crc_cfg) begin
        crc_cfg_q <= crc_cfg_clamped;
      end
      if (sel_crc_poly) begin
        crc_poly_q <= snslink_pkg::crc_t
            '(merge(REG_W'(crc_poly_q), wdata, wstrb, snslink_pkg::CRC_VAL_WMASK));
      end
      if (sel_crc_init) begin
        crc_init_q <= snslink_pkg::crc_t
            '(merge(REG_W'(crc_init_q), wdata, wstrb, snslink_pkg::CRC_VAL_WMASK));
      end
      if (sel_crc_xorout) begin
        crc_xorout_q <= snslink_pkg::crc_t
            '(merge(REG_W'(crc_xorout_q), wdata, wstrb, snslink_pkg::CRC_VAL_WMASK));
      end
      if (sel_txcrc_cfg) begin
        txcrc_cfg_q <= txcrc_cfg_clamped;
      end
      if (sel_txcrc_poly) begin
        txcrc_poly_q <= snslink_pkg::crc_t
            '(merge(REG_W'(txcrc_poly_q), wdata, wstrb, snslink_pkg::CRC_VAL_WMASK));
      end
      if (sel_txcrc_init) begin
        txcrc_init_q <= snslink_pkg::crc_t
            '(merge(REG_W'(txcrc_init_q), wdata, wstrb, snslink_pkg::CRC_VAL_WMASK));
      end
      if (sel_txcrc_xorout) begin
        txcrc_xorout_q <= snslink_pkg::crc_t
            '(merge(REG_W'(txcrc_xorout_q), wdata, wstrb, snslink_pkg::CRC_VAL_WMASK));
      end
      if (sel_err_lo) begin
        err_mask_q[REG_W-1:0] <= merge(err_mask_q[REG_W-1:0], wdata, wstrb, '1);
      end
      if (sel_err_hi) begin
        err_mask_q[2*REG_W-1:REG_W] <= merge(err_mask_q[2*REG_W-1:REG_W], wdata, wstrb, '1);
      end
      if (sel_warn_lo) begin
        warn_mask_q[REG_W-1:0] <= merge(warn_mask_q[REG_W-1:0], wdata, wstrb, '1);
      end
      if (sel_warn_hi) begin
        warn_mask_q[2*REG_W-1:REG_W] <= merge(warn_mask_q[2*REG_W-1:REG_W], wdata, wstrb, '1);
      end
      if (sel_err_thr) begin
        err_thr_q <= snslink_pkg::clamp_thr(
            snslink_pkg::err_cnt_t'(merge(
                REG_W'(err_thr_q), wdata, wstrb, snslink_pkg::ERR_THR_WMASK
            )),
            THR_MAX
        );
      end
    end
  end

  // Missed triggers: a write with a strobe loads the counter (the miss of
  // that cycle is not counted), otherwise each miss counts, saturating.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q <= '0;
    end else if (do_write && sel_miss && (wstrb != '0)) begin
      miss_q <= snslink_pkg::miss_t'(merge(REG_W'(miss_q), wdata, wstrb, snslink_pkg::MISS_WMASK));
    end else if (miss_i && (REG_W'(miss_q) != MISS_MAX)) begin
      miss_q <= miss_q + snslink_pkg::miss_t'(1);
    end
  end

  // Status: set at the end of the verdict or miss cycle; a set wins over
  // a clear in the same cycle.
  always_comb begin
    status_set                            = '0;
    status_set[snslink_pkg::ST_DONE]      = verdict_i;
    status_set[snslink_pkg::ST_OK]        = verdict_i && flags_i.ok;
    status_set[snslink_pkg::ST_CRC_ERR]   = verdict_i && flags_i.crc_err;
    status_set[snslink_pkg::ST_TIMEOUT]   = verdict_i && flags_i.timeout;
    status_set[snslink_pkg::ST_STUCK]     = verdict_i && (flags_i.stuck_hi || flags_i.stuck_lo);
    status_set[snslink_pkg::ST_SENS_ERR]  = verdict_i && flags_i.sens_err;
    status_set[snslink_pkg::ST_SENS_WARN] = verdict_i && flags_i.sens_warn;
    status_set[snslink_pkg::ST_TRIG_MISS] = miss_i;
  end
  assign status_clr = (do_write && sel_status) ? ones_written : '0;
  assign link_clr_o = do_write && sel_status && ones_written[snslink_pkg::ST_LINK_FAULT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_set | (status_q & ~status_clr)) & STATUS_STORED;
    end
  end

  always_comb begin
    status_view = status_q;
    status_view[snslink_pkg::ST_LINK_FAULT] = link_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_view & irq_en_q);
    end
  end

  assign start_cmd_o = do_write && sel_cmd && ones_written[snslink_pkg::CMD_START];
  assign snap_o = do_read && sel_res_stat;

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign ctrl_o = ctrl_q;
  assign period_o = period_q;
  assign format_o = format_q;
  assign sck_div_o = sck_div_q;
  assign cs_time_o = cs_time_q;
  assign frame_o = frame_q;
  assign tx_cmd_o = tx_cmd_q;
  assign crc_par_o = '{
          width: crc_cfg_q.width,
          poly: crc_poly_q,
          init: crc_init_q,
          xorout: crc_xorout_q,
          refout: crc_cfg_q.refout
      };
  assign crc_cfg_o = crc_cfg_q;
  assign txcrc_par_o = '{
          width: txcrc_cfg_q.width,
          poly: txcrc_poly_q,
          init: txcrc_init_q,
          xorout: txcrc_xorout_q,
          refout: txcrc_cfg_q.refout
      };
  assign txcrc_field_lsb_o = txcrc_cfg_q.field_lsb;
  assign err_mask_o = err_mask_q;
  assign warn_mask_o = warn_mask_q;
  assign err_thr_o = err_thr_q;
  assign irq_o = irq_q;

  // -------------------------------------------------------------------------
  // Read mux and response
  // -------------------------------------------------------------------------
  snslink_pkg::reg_t rdata;
  snslink_pkg::reg_t state_word;
  snslink_pkg::reg_t res_stat_word;
  logic rsp_valid_q;
  logic rsp_error_q;
  snslink_pkg::reg_t rsp_rdata_q;

  always_comb begin
    state_word = '0;
    state_word[snslink_pkg::STATE_BUSY] = busy_i;
    state_word[snslink_pkg::STATE_LINK_FAULT] = link_i;
    state_word[snslink_pkg::STATE_ERR_CNT_LSB+:snslink_pkg::ERR_CNT_W] = err_cnt_i;
  end
  assign res_stat_word = REG_W'({latest_flags_i, new_i, latest_count_i});

  always_comb begin
    rdata = '0;
    case (1'b1)
      sel_id:           rdata = ID_VALUE;
      sel_ctrl:         rdata = ctrl_q;
      sel_status:       rdata = status_view;
      sel_irq_en:       rdata = irq_en_q;
      sel_state:        rdata = state_word;
      sel_period:       rdata = REG_W'(period_q);
      sel_miss:         rdata = REG_W'(miss_q);
      sel_format:       rdata = format_q;
      sel_sck:          rdata = REG_W'(sck_div_q);
      sel_cs_time:      rdata = cs_time_q;
      sel_frame:        rdata = frame_q;
      sel_tx_cmd:       rdata = tx_cmd_q;
      sel_crc_cfg:      rdata = crc_cfg_q;
      sel_crc_poly:     rdata = REG_W'(crc_poly_q);
      sel_crc_init:     rdata = REG_W'(crc_init_q);
      sel_crc_xorout:   rdata = REG_W'(crc_xorout_q);
      sel_txcrc_cfg:    rdata = txcrc_cfg_q;
      sel_txcrc_poly:   rdata = REG_W'(txcrc_poly_q);
      sel_txcrc_init:   rdata = REG_W'(txcrc_init_q);
      sel_txcrc_xorout: rdata = REG_W'(txcrc_xorout_q);
      sel_err_lo:       rdata = err_mask_q[REG_W-1:0];
      sel_err_hi:       rdata = err_mask_q[2*REG_W-1:REG_W];
      sel_warn_lo:      rdata = warn_mask_q[REG_W-1:0];
      sel_warn_hi:      rdata = warn_mask_q[2*REG_W-1:REG_W];
      sel_err_thr:      rdata = REG_W'(err_thr_q);
      sel_res_stat:     rdata = res_stat_word;
      sel_res_lo:       rdata = snap_data_i[REG_W-1:0];
      sel_res_hi:       rdata = snap_data_i[2*REG_W-1:REG_W];
      sel_res_crc:      rdata = {snap_count_i, snap_crc_i};
      default:          rdata = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_valid_q <= req_i.valid;
      rsp_error_q <= bad_access;
      rsp_rdata_q <= do_read ? rdata : '0;
    end
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = rsp_valid_q;
    rsp_o.rdata = rsp_rdata_q;
    rsp_o.error = rsp_error_q;
  end

`ifndef SYNTHESIS
  initial begin
    a_div_min_range :
    assert (CFG.sck_div_min <= 255)
    else $fatal(1, "snslink_regs: CFG.sck_div_min must be 0 to 255");
    a_div_reset_range :
    assert (CFG.sck_div_reset <= 255 && CFG.sck_div_reset >= CFG.sck_div_min)
    else $fatal(1, "snslink_regs: CFG.sck_div_reset must be sck_div_min to 255");
    a_thr_max_range :
    assert (CFG.err_thr_max >= 1 && CFG.err_thr_max <= 255)
    else $fatal(1, "snslink_regs: CFG.err_thr_max must be 1 to 255");
    a_thr_reset_range :
    assert (CFG.err_thr_reset >= 1 && CFG.err_thr_reset <= CFG.err_thr_max)
    else $fatal(1, "snslink_regs: CFG.err_thr_reset must be 1 to err_thr_max");
  end

  // verilog_format: off
  // One response per request, in the next cycle; no data with an error.
  a_response_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> rsp_o.valid == $past(req_i.valid))
  else $error("snslink_regs: response not exactly one cycle after its request");

  a_rdata_only_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.valid && rsp_o.error |-> rsp_o.rdata == '0)
  else $error("snslink_regs: read data on an error response");

  // The frame registers never change while a frame owns them.
  a_locked_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    locked |=> $stable(format_q) && $stable(sck_div_q) && $stable(cs_time_q) &&
      $stable(frame_q) && $stable(crc_cfg_q) && $stable(crc_poly_q) && $stable(crc_init_q) &&
      $stable(crc_xorout_q) && $stable(txcrc_cfg_q) && $stable(txcrc_poly_q) &&
      $stable(txcrc_init_q) && $stable(txcrc_xorout_q) && $stable(err_mask_q) &&
      $stable(warn_mask_q) && $stable(err_thr_q))
  else $error("snslink_regs: a locked register changed");

  // The clamped fields stay in range, the floors and ceilings hold.
  a_ranges :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frame_q.rx_len >= snslink_pkg::len_t'(snslink_pkg::RX_LEN_MIN) &&
    frame_q.rx_len <= snslink_pkg::len_t'(snslink_pkg::RX_LEN_MAX) &&
    frame_q.tx_len <= snslink_pkg::tx_len_t'(snslink_pkg::TX_LEN_MAX) &&
    crc_cfg_q.width >= snslink_pkg::crc_width_t'(snslink_pkg::CRC_MIN_W) &&
    crc_cfg_q.width <= snslink_pkg::crc_width_t'(snslink_pkg::CRC_MAX_W) &&
    txcrc_cfg_q.width >= snslink_pkg::crc_width_t'(snslink_pkg::CRC_MIN_W) &&
    txcrc_cfg_q.width <= snslink_pkg::crc_width_t'(snslink_pkg::CRC_MAX_W) &&
    err_thr_q >= snslink_pkg::err_cnt_t'(1) && err_thr_q <= THR_MAX)
  else $error("snslink_regs: a clamped field out of range");

  if (CFG.sck_div_min > 0) begin : g_div_floor
    a_div_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sck_div_q >= DIV_MIN)
    else $error("snslink_regs: SCK_DIV below its floor");
  end
  // verilog_format: on
`endif

endmodule
