// SPI sensor link: an SPI master that polls a sensor on a trigger, samples
// MISO with delay compensation, checks each frame bit-serially (CRC, start
// bit, stuck line, sensor bits) and hands the result to the bus and to the
// logic beside the block.
module snslink #(
    parameter snslink_pkg::snslink_cfg_t CFG = snslink_pkg::SNSLINK_CFG_DEFAULT,
    parameter type reg_req_t = cmn_pkg::reg_req_t,
    parameter type reg_rsp_t = cmn_pkg::reg_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  reg_req_t             reg_req_i,
    output reg_rsp_t             reg_rsp_o,
    output logic                 sck_o,
    output logic                 cs_no,
    output logic                 mosi_o,
    input  logic                 miso_i,
    input  logic                 trig_i,
    output logic                 irq_o,
    output logic                 link_fault_o,
    output logic                 res_valid_o,
    output snslink_pkg::result_t res_o
);

  logic rst_n;

  // Configuration.
  snslink_pkg::ctrl_t ctrl;
  snslink_pkg::tmr_t period;
  snslink_pkg::format_t format;
  snslink_pkg::div_t sck_div;
  snslink_pkg::cs_timing_t cs_time;
  snslink_pkg::frame_fmt_t frame_fmt;
  snslink_pkg::reg_t tx_cmd;
  snslink_pkg::crc_par_t crc_par;
  snslink_pkg::crc_cfg_t crc_cfg;
  snslink_pkg::crc_par_t txcrc_par;
  logic txcrc_field_lsb;
  snslink_pkg::data_t err_mask;
  snslink_pkg::data_t warn_mask;
  snslink_pkg::err_cnt_t err_thr;
  logic start_cmd;
  logic link_clr;
  logic snap;

  // Frame control.
  logic accept;
  logic accept_q;
  logic miss;
  logic ready;
  logic timing_ready;
  logic rx_free;
  logic sample;
  logic tx_next;
  logic tx_clear;
  snslink_pkg::per_t periods;

  // Receive path.
  logic bit_valid;
  logic bit_value;
  snslink_pkg::len_t bit_idx;
  logic last_bit;
  logic timeout;
  logic crc_bit;
  snslink_pkg::crc_t crc_next;
  logic verdict;
  snslink_pkg::frame_res_t frame_res;
  snslink_pkg::err_cnt_t err_cnt;
  logic link_fault;
  snslink_pkg::result_t latest;
  snslink_pkg::data_t snap_data;
  snslink_pkg::crc_t snap_crc;
  snslink_pkg::fcnt_t snap_count;
  logic result_new;

  cmn_rst_sync #(
      .STAGES(snslink_pkg::SYNC_STAGES)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Ready: the timing generator can start a frame and no bit of the
  // previous frame is still to come.
  assign ready = timing_ready && rx_free;

  snslink_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .req_i            (reg_req_i),
      .rsp_o            (reg_rsp_o),
      .busy_i           (!ready),
      .accept_i         (accept),
      .err_cnt_i        (err_cnt),
      .link_i           (link_fault),
      .verdict_i        (verdict),
      .flags_i          (frame_res.flags),
      .miss_i           (miss),
      .latest_count_i   (latest.count),
      .latest_flags_i   (latest.flags),
      .snap_data_i      (snap_data),
      .snap_crc_i       (snap_crc),
      .snap_count_i     (snap_count),
      .new_i            (result_new),
      .snap_o           (snap),
      .ctrl_o           (ctrl),
      .period_o         (period),
      .format_o         (format),
      .sck_div_o        (sck_div),
      .cs_time_o        (cs_time),
      .frame_o          (frame_fmt),
      .tx_cmd_o         (tx_cmd),
      .crc_par_o        (crc_par),
      .crc_cfg_o        (crc_cfg),
      .txcrc_par_o      (txcrc_par),
      .txcrc_field_lsb_o(txcrc_field_lsb),
      .err_mask_o       (err_mask),
      .warn_mask_o      (warn_mask),
      .err_thr_o        (err_thr),
      .start_cmd_o      (start_cmd),
      .link_clr_o       (link_clr),
      .irq_o            (irq_o)
  );

  snslink_trigger u_trigger (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .en_i       (ctrl.en),
      .trig_src_i (ctrl.trig_src),
      .period_i   (period),
      .start_cmd_i(start_cmd),
      .trig_i     (trig_i),
      .ready_i    (ready),
      .accept_o   (accept),
      .miss_o     (miss)
  );

  snslink_timing u_timing (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .start_i   (accept),
      .cpol_i    (format.cpol),
      .cpha_i    (format.cpha),
      .sck_div_i (sck_div),
      .setup_i   (cs_time.setup),
      .hold_i    (cs_time.hold),
      .gap_i     (cs_time.gap),
      .periods_i (periods),
      .sck_o     (sck_o),
      .cs_no     (cs_no),
      .sample_o  (sample),
      .tx_next_o (tx_next),
      .tx_clear_o(tx_clear),
      .ready_o   (timing_ready)
  );

  snslink_tx u_tx (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .load_i     (accept),
      .next_i     (tx_next),
      .clear_i    (tx_clear),
      .cmd_i      (tx_cmd),
      .tx_len_i   (frame_fmt.tx_len),
      .txcrc_en_i (format.txcrc_en),
      .par_i      (txcrc_par),
      .field_lsb_i(txcrc_field_lsb),
      .mosi_o     (mosi_o)
  );

  snslink_sampler u_sampler (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .miso_i        (miso_i),
      .start_i       (accept),
      .sample_i      (sample),
      .timing_ready_i(timing_ready),
      .comp_i        (frame_fmt.comp),
      .rx_len_i      (frame_fmt.rx_len),
      .start_en_i    (format.start_en),
      .start_pol_i   (format.start_pol),
      .start_tmo_i   (frame_fmt.start_tmo),
      .bit_valid_o   (bit_valid),
      .bit_o         (bit_value),
      .idx_o         (bit_idx),
      .last_o        (last_bit),
      .timeout_o     (timeout),
      .periods_o     (periods),
      .rx_free_o     (rx_free)
  );

  // The receive CRC restarts one cycle after the accept: an accept may
  // come in the last-bit cycle of the frame before, whose verdict still
  // needs that frame's CRC. No bit arrives that early in a frame.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= accept;
    end
  end

  snslink_crc u_rx_crc (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .load_i     (accept_q),
      .bit_valid_i(crc_bit),
      .bit_i      (bit_value),
      .par_i      (crc_par),
      .crc_next_o (crc_next)
  );

  snslink_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .start_i     (accept),
      .bit_valid_i (bit_valid),
      .bit_i       (bit_value),
      .idx_i       (bit_idx),
      .last_i      (last_bit),
      .timeout_i   (timeout),
      .rx_len_i    (frame_fmt.rx_len),
      .crc_en_i    (format.crc_en),
      .crc_width_i (crc_cfg.width),
      .field_lsb_i (crc_cfg.field_lsb),
      .crc_pos_i   (crc_cfg.crc_pos),
      .crc_skip_i  (crc_cfg.crc_skip),
      .crc_next_i  (crc_next),
      .stuck_en_i  (format.stuck_en),
      .err_pol_i   (format.err_pol),
      .warn_pol_i  (format.warn_pol),
      .err_mask_i  (err_mask),
      .warn_mask_i (warn_mask),
      .err_thr_i   (err_thr),
      .link_clr_i  (link_clr),
      .crc_bit_o   (crc_bit),
      .verdict_o   (verdict),
      .frame_o     (frame_res),
      .err_cnt_o   (err_cnt),
      .link_fault_o(link_fault)
  );

  snslink_result u_result (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .verdict_i   (verdict),
      .frame_i     (frame_res),
      .snap_i      (snap),
      .res_valid_o (res_valid_o),
      .res_o       (latest),
      .snap_data_o (snap_data),
      .snap_crc_o  (snap_crc),
      .snap_count_o(snap_count),
      .new_o       (result_new)
  );

  assign res_o = latest;
  assign link_fault_o = link_fault;

`ifndef SYNTHESIS
  // verilog_format: off
  // CS, SCK and MOSI rest while the block is in reset.
  a_pins_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> cs_no && !sck_o && !mosi_o)
  else $error("snslink: SPI pins not idle in reset");

  // A verdict follows every accepted frame before the next accept, and
  // comes only for an accepted frame (frame_open: accepted, last bit not
  // yet presented).
  logic frame_open_q;
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
    end else if (accept) begin
      frame_open_q <= 1'b1;
    end else if (last_bit) begin
      frame_open_q <= 1'b0;
    end
  end

  a_accept_after_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_n) accept |-> !frame_open_q || last_bit)
  else $error("snslink: frame accepted before the verdict of the one before");

  a_verdict_of_open_frame :
  assert property (@(posedge clk_i) disable iff (!rst_n) last_bit |-> frame_open_q)
  else $error("snslink: a verdict without an accepted frame");

  // No bit reaches the receive CRC in the cycle it restarts.
  a_no_bit_at_crc_load :
  assert property (@(posedge clk_i) disable iff (!rst_n) accept_q |-> !crc_bit)
  else $error("snslink: a bit presented in the cycle the receive CRC restarts");

  // The result strobe follows the last bit by exactly one cycle.
  a_valid_after_last_bit :
  assert property (@(posedge clk_i) disable iff (!rst_n) last_bit |=> res_valid_o)
  else $error("snslink: no result in the cycle after the last bit");

  // MOSI is 0 whenever CS is high.
  a_mosi_zero_outside_frame :
  assert property (@(posedge clk_i) disable iff (!rst_n) cs_no && $past(cs_no) |-> !mosi_o ||
    $past(accept))
  else $error("snslink: MOSI active outside a frame");
  // verilog_format: on
`endif

endmodule
