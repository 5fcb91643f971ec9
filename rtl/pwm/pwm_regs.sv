// PWM register block: decodes the register bus, holds the configuration,
// the sticky status (write one to clear) and the interrupt, answers every
// request one cycle later with its read data or a bus error.
module pwm_regs #(
    parameter pwm_pkg::pwm_cfg_t CFG = pwm_pkg::PWM_CFG_DEFAULT,
    parameter type reg_req_t = cmn_pkg::reg_req_t,
    parameter type reg_rsp_t = cmn_pkg::reg_rsp_t
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  reg_req_t                                   req_i,
    output reg_rsp_t                                   rsp_o,
    // time base
    output logic                                       en_o,
    output pwm_pkg::cnt_mode_e                         mode_o,
    output logic                                       lock_o,
    output logic                                       prd_imm_o,
    output logic                                       phsen_o,
    output pwm_pkg::dir_e                              phsdir_o,
    output logic                                       oe_o,
    output pwm_pkg::synco_sel_e                        synco_sel_o,
    output pwm_pkg::presc_t                            prescale_o,
    output pwm_pkg::cnt_t                              phase_o,
    output logic                                       prd_we_o,
    output pwm_pkg::cnt_t                              prd_wdata_o,
    input  pwm_pkg::cnt_t                              prd_shadow_i,
    input  pwm_pkg::cnt_t                              prd_i,
    input  pwm_pkg::cnt_t                              cnt_i,
    input  pwm_pkg::dir_e                              dir_i,
    output logic                                       swsync_o,
    // channels
    output logic                [      CFG.num_ch-1:0] cmpa_we_o,
    output pwm_pkg::cnt_t       [      CFG.num_ch-1:0] cmpa_wdata_o,
    output logic                [      CFG.num_ch-1:0] cmpb_we_o,
    output pwm_pkg::cnt_t       [      CFG.num_ch-1:0] cmpb_wdata_o,
    input  pwm_pkg::cnt_t       [      CFG.num_ch-1:0] shadow_a_i,
    input  pwm_pkg::cnt_t       [      CFG.num_ch-1:0] shadow_b_i,
    input  pwm_pkg::cnt_t       [      CFG.num_ch-1:0] cmpa_i,
    input  pwm_pkg::cnt_t       [      CFG.num_ch-1:0] cmpb_i,
    output pwm_pkg::load_mode_e [      CFG.num_ch-1:0] loada_o,
    output pwm_pkg::load_mode_e [      CFG.num_ch-1:0] loadb_o,
    output logic                [      CFG.num_ch-1:0] db_dual_o,
    output logic                [      CFG.num_ch-1:0] db_inv_o,
    output logic                [      CFG.num_ch-1:0] db_src_o,
    output pwm_pkg::trip_act_e  [      CFG.num_ch-1:0] tz_hi_o,
    output pwm_pkg::trip_act_e  [      CFG.num_ch-1:0] tz_lo_o,
    output pwm_pkg::aq_ctrl_t   [      CFG.num_ch-1:0] aq_a_o,
    output pwm_pkg::aq_ctrl_t   [      CFG.num_ch-1:0] aq_b_o,
    output pwm_pkg::dead_t      [      CFG.num_ch-1:0] red_o,
    output pwm_pkg::dead_t      [      CFG.num_ch-1:0] fed_o,
    input  pwm_pkg::out_state_t [      CFG.num_ch-1:0] out_state_i,
    // trip zones
    output logic                [    CFG.num_trip-1:0] ost_en_o,
    output logic                [    CFG.num_trip-1:0] cbc_en_o,
    output logic                [    CFG.num_trip-1:0] async_en_o,
    output pwm_pkg::filt_t                             filt_o,
    output logic                                       frc_ost_o,
    output logic                                       frc_cbc_o,
    output logic                                       clr_ost_o,
    input  logic                                       ost_i,
    input  logic                                       cbc_i,
    input  logic                                       trip_i,
    input  logic                [    CFG.num_trip-1:0] trip_sync_i,
    input  logic                [    CFG.num_trip-1:0] hit_i,
    // events
    output pwm_pkg::cnt_t       [pwm_pkg::NUM_SOC-1:0] soc_val_o,
    output pwm_pkg::soc_dir_e   [pwm_pkg::NUM_SOC-1:0] soc_dir_o,
    output pwm_pkg::soc_n_t     [pwm_pkg::NUM_SOC-1:0] soc_n_o,
    output logic                [pwm_pkg::NUM_SOC-1:0] soc_we_o,
    // status sources
    input  logic                                       zero_i,
    input  logic                                       period_i,
    input  logic                                       cbc_set_i,
    input  logic                [pwm_pkg::NUM_SOC-1:0] soc_i,
    input  logic                [      CFG.num_ch-1:0] ilk_i,
    output logic                                       irq_o
);

  localparam int unsigned NUM_CH = CFG.num_ch;
  localparam int unsigned NUM_TRIP = CFG.num_trip;
  localparam int unsigned WORD_LSB = 2;  // byte address bits below a word
  localparam int unsigned CH_IDX_LSB = 5;  // channel index in a channel address
  localparam int unsigned CH_IDX_W = 3;
  localparam int unsigned BLOCK_LSB = 8;  // global (0) or channel (1) block
  localparam logic [3:0] BLOCK_GLOBAL = 4'h0;
  localparam logic [3:0] BLOCK_CH = 4'h1;
  localparam pwm_pkg::reg_addr_t CH_OFFSET_MASK = 12'h01C;

  localparam cmn_pkg::bus_data_t TRIP_BITS = cmn_pkg::bus_data_t'((1 << NUM_TRIP) - 1);
  localparam cmn_pkg::bus_data_t CH_BITS = cmn_pkg::bus_data_t'((1 << NUM_CH) - 1);
  localparam cmn_pkg::bus_data_t TZ_SEL_WMASK = (TRIP_BITS << pwm_pkg::TZ_OST_LSB) |
      (TRIP_BITS << pwm_pkg::TZ_CBC_LSB) | (TRIP_BITS << pwm_pkg::TZ_ASYNC_LSB);
  localparam cmn_pkg::bus_data_t STATUS_MASK =
      cmn_pkg::bus_data_t'((1 << pwm_pkg::ST_EVENT_BITS) - 1) |
      (CH_BITS << pwm_pkg::ST_ILK_LSB) | (TRIP_BITS << pwm_pkg::ST_TRIP_LSB);
  // The one-shot status bit is the trip unit's latch, not a flop here.
  localparam cmn_pkg::bus_data_t STATUS_STORED = STATUS_MASK &
      ~(cmn_pkg::bus_data_t'(1) << pwm_pkg::ST_OST);
  // Locked trip inputs keep their one-shot and asynchronous enables: a CFG
  // safety floor, so the register clamps to it instead of clearing them.
  localparam cmn_pkg::bus_data_t TZ_SEL_FLOOR = cmn_pkg::bus_data_t'({
    8'h00, CFG.trip_lock, 8'h00, CFG.trip_lock
  }) & TZ_SEL_WMASK;
  localparam cmn_pkg::bus_data_t TZ_SEL_RESET = (cmn_pkg::bus_data_t'({
    8'h00, CFG.trip_async_en, CFG.trip_cbc_en, CFG.trip_ost_en
  }) & TZ_SEL_WMASK) | TZ_SEL_FLOOR;
  localparam pwm_pkg::dead_t MIN_DEAD = pwm_pkg::dead_t'(CFG.min_dead);
  localparam pwm_pkg::db_delay_t DB_RESET = '{
      rsvd_31_26: '0,
      fed: MIN_DEAD,
      rsvd_15_10: '0,
      red: MIN_DEAD
  };
  localparam cmn_pkg::bus_data_t ID_VALUE = {
    pwm_pkg::ID_TAG, 4'(NUM_TRIP), 4'(NUM_CH), pwm_pkg::ID_VERSION
  };

  // -------------------------------------------------------------------------
  // Decode
  // -------------------------------------------------------------------------
  pwm_pkg::reg_addr_t word_addr;
  logic in_global;
  logic in_ch;
  logic [CH_IDX_W-1:0] ch_idx;
  pwm_pkg::reg_addr_t ch_offset;
  logic [NUM_CH-1:0] ch_hit;
  logic sel_id;
  logic sel_ctrl;
  logic sel_period;
  logic sel_phase;
  logic sel_count;
  logic sel_period_act;
  logic sel_cmd;
  logic sel_status;
  logic sel_irq_en;
  logic sel_tz_sel;
  logic sel_tz_filt;
  logic sel_tz_state;
  logic [pwm_pkg::NUM_SOC-1:0] sel_soc;
  logic sel_ch_cmpa;
  logic sel_ch_cmpb;
  logic sel_ch_ctrl;
  logic sel_ch_aq_a;
  logic sel_ch_aq_b;
  logic sel_ch_db;
  logic sel_ch_cmp_act;
  logic sel_ch_out_state;
  logic mapped;
  logic read_only;
  logic bad_access;
  logic do_write;
  cmn_pkg::bus_data_t wdata;
  cmn_pkg::bus_strb_t wstrb;
  cmn_pkg::bus_data_t strobe_bits;
  cmn_pkg::bus_data_t ones_written;

  assign word_addr = {req_i.addr[cmn_pkg::BUS_ADDR_W-1:WORD_LSB], 2'b00};
  assign in_global = (word_addr[cmn_pkg::BUS_ADDR_W-1:BLOCK_LSB] == BLOCK_GLOBAL);
  assign in_ch = (word_addr[cmn_pkg::BUS_ADDR_W-1:BLOCK_LSB] == BLOCK_CH);
  assign ch_idx = word_addr[CH_IDX_LSB+:CH_IDX_W];
  assign ch_offset = word_addr & CH_OFFSET_MASK;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch_hit
    assign ch_hit[ch] = in_ch && (ch_idx == CH_IDX_W'($unsigned(ch)));
  end

  assign sel_id = in_global && (word_addr == pwm_pkg::REG_ID);
  assign sel_ctrl = in_global && (word_addr == pwm_pkg::REG_CTRL);
  assign sel_period = in_global && (word_addr == pwm_pkg::REG_PERIOD);
  assign sel_phase = in_global && (word_addr == pwm_pkg::REG_PHASE);
  assign sel_count = in_global && (word_addr == pwm_pkg::REG_COUNT);
  assign sel_period_act = in_global && (word_addr == pwm_pkg::REG_PERIOD_ACT);
  assign sel_cmd = in_global && (word_addr == pwm_pkg::REG_CMD);
  assign sel_status = in_global && (word_addr == pwm_pkg::REG_STATUS);
  assign sel_irq_en = in_global && (word_addr == pwm_pkg::REG_IRQ_EN);
  assign sel_tz_sel = in_global && (word_addr == pwm_pkg::REG_TZ_SEL);
  assign sel_tz_filt = in_global && (word_addr == pwm_pkg::REG_TZ_FILT);
  assign sel_tz_state = in_global && (word_addr == pwm_pkg::REG_TZ_STATE);
  assign sel_soc[pwm_pkg::SOC_A] = in_global && (word_addr == pwm_pkg::REG_SOCA);
  assign sel_soc[pwm_pkg::SOC_B] = in_global && (word_addr == pwm_pkg::REG_SOCB);

  // Channel register within the addressed channel's block (any channel).
  assign sel_ch_cmpa = (|ch_hit) && (ch_offset == pwm_pkg::CH_CMPA);
  assign sel_ch_cmpb = (|ch_hit) && (ch_offset == pwm_pkg::CH_CMPB);
  assign sel_ch_ctrl = (|ch_hit) && (ch_offset == pwm_pkg::CH_CTRL);
  assign sel_ch_aq_a = (|ch_hit) && (ch_offset == pwm_pkg::CH_AQ_A);
  assign sel_ch_aq_b = (|ch_hit) && (ch_offset == pwm_pkg::CH_AQ_B);
  assign sel_ch_db = (|ch_hit) && (ch_offset == pwm_pkg::CH_DB_DELAY);
  assign sel_ch_cmp_act = (|ch_hit) && (ch_offset == pwm_pkg::CH_CMP_ACT);
  assign sel_ch_out_state = (|ch_hit) && (ch_offset == pwm_pkg::CH_OUT_STATE);

  assign mapped = sel_id || sel_ctrl || sel_period || sel_phase || sel_count || sel_period_act ||
      sel_cmd || sel_status || sel_irq_en || sel_tz_sel || sel_tz_filt || sel_tz_state ||
      (|sel_soc) || (|ch_hit);
  assign read_only = sel_id || sel_count || sel_period_act || sel_tz_state || sel_ch_cmp_act ||
      sel_ch_out_state;
  assign bad_access = req_i.valid && (!mapped || (req_i.write && read_only));
  assign do_write = req_i.valid && req_i.write && !bad_access;

  assign wdata = req_i.wdata;
  assign wstrb = req_i.wstrb;
  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < cmn_pkg::BUS_STRB_W; byte_idx++) begin
      strobe_bits[byte_idx*8+:8] = {8{wstrb[byte_idx]}};
    end
  end
  // Bits written as 1 under a strobe: the write-one-to-clear and command bits.
  assign ones_written = wdata & strobe_bits;

  // A strobed write merged into a register's current value, masked to its
  // writable bits.
  function automatic cmn_pkg::bus_data_t merge(
      cmn_pkg::bus_data_t current, cmn_pkg::bus_data_t new_data, cmn_pkg::bus_strb_t strobes,
      cmn_pkg::bus_data_t mask);
    return cmn_pkg::apply_strobes(current, new_data, strobes) & mask;
  endfunction

  // -------------------------------------------------------------------------
  // Global registers
  // -------------------------------------------------------------------------
  pwm_pkg::ctrl_t ctrl_q;
  pwm_pkg::cnt_t phase_q;
  cmn_pkg::bus_data_t irq_en_q;
  pwm_pkg::tz_sel_t tz_sel_q;
  pwm_pkg::filt_t filt_q;
  pwm_pkg::soc_ctrl_t [pwm_pkg::NUM_SOC-1:0] soc_q;
  cmn_pkg::bus_data_t status_q;
  cmn_pkg::bus_data_t status_set;
  cmn_pkg::bus_data_t status_clr;
  cmn_pkg::bus_data_t status_view;
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q   <= '0;
      phase_q  <= '0;
      irq_en_q <= '0;
      tz_sel_q <= pwm_pkg::tz_sel_t'(TZ_SEL_RESET);
      filt_q   <= '0;
    end else if (do_write) begin
      if (sel_ctrl) begin
        ctrl_q <= pwm_pkg::ctrl_t'(merge(ctrl_q, wdata, wstrb, pwm_pkg::CTRL_WMASK));
      end
      if (sel_phase) begin
        phase_q <=
            pwm_pkg::cnt_t'(merge(cmn_pkg::bus_data_t'(phase_q), wdata, wstrb, pwm_pkg::CNT_WMASK));
      end
      if (sel_irq_en) begin
        irq_en_q <= merge(irq_en_q, wdata, wstrb, STATUS_MASK);
      end
      if (sel_tz_sel) begin
        tz_sel_q <= pwm_pkg::tz_sel_t'(merge(tz_sel_q, wdata, wstrb, TZ_SEL_WMASK) | TZ_SEL_FLOOR);
      end
      if (sel_tz_filt) begin
        filt_q <= pwm_pkg::filt_t
            '(merge(cmn_pkg::bus_data_t'(filt_q), wdata, wstrb, pwm_pkg::FILT_WMASK));
      end
    end
  end

  for (genvar soc_idx = 0; soc_idx < pwm_pkg::NUM_SOC; soc_idx++) begin : g_soc_reg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        soc_q[soc_idx] <= '0;
      end else if (do_write && sel_soc[soc_idx]) begin
        soc_q[soc_idx] <=
            pwm_pkg::soc_ctrl_t'(merge(soc_q[soc_idx], wdata, wstrb, pwm_pkg::SOC_WMASK));
      end
    end
    assign soc_val_o[soc_idx] = soc_q[soc_idx].val;
    assign soc_dir_o[soc_idx] = soc_q[soc_idx].dir;
    assign soc_n_o[soc_idx]   = soc_q[soc_idx].n;
    assign soc_we_o[soc_idx]  = do_write && sel_soc[soc_idx];
  end

  // Status: the one-shot trip bit is the trip unit's latch itself; the
  // others are sticky here. A set wins over a clear in the same cycle.
  always_comb begin
    status_set = '0;
    status_set[pwm_pkg::ST_ZERO] = zero_i;
    status_set[pwm_pkg::ST_PERIOD] = period_i;
    status_set[pwm_pkg::ST_CBC] = cbc_set_i;
    status_set[pwm_pkg::ST_SOCA] = soc_i[pwm_pkg::SOC_A];
    status_set[pwm_pkg::ST_SOCB] = soc_i[pwm_pkg::SOC_B];
    status_set[pwm_pkg::ST_ILK_LSB+:NUM_CH] = ilk_i;
    status_set[pwm_pkg::ST_TRIP_LSB+:NUM_TRIP] = hit_i;
  end
  assign status_clr = (do_write && sel_status) ? ones_written : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_set | (status_q & ~status_clr)) & STATUS_STORED;
    end
  end

  always_comb begin
    status_view = status_q;
    status_view[pwm_pkg::ST_OST] = ost_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_view & irq_en_q);
    end
  end

  assign en_o = ctrl_q.en;
  assign mode_o = ctrl_q.mode;
  assign lock_o = ctrl_q.lock;
  assign prd_imm_o = ctrl_q.prd_imm;
  assign phsen_o = ctrl_q.phsen;
  assign phsdir_o = ctrl_q.phsdir;
  assign oe_o = ctrl_q.oe;
  assign synco_sel_o = ctrl_q.synco_sel;
  assign prescale_o = ctrl_q.prescale;
  assign phase_o = phase_q;
  assign ost_en_o = tz_sel_q.ost_en[NUM_TRIP-1:0];
  assign cbc_en_o = tz_sel_q.cbc_en[NUM_TRIP-1:0];
  assign async_en_o = tz_sel_q.async_en[NUM_TRIP-1:0];
  assign filt_o = filt_q;
  assign irq_o = irq_q;

  // Shadows live in their units; the write carries the merged value.
  assign prd_we_o = do_write && sel_period;
  assign prd_wdata_o = pwm_pkg::cnt_t'(merge(
      cmn_pkg::bus_data_t'(prd_shadow_i), wdata, wstrb, pwm_pkg::CNT_WMASK
  ));

  // Commands act at the end of the write cycle.
  assign swsync_o = do_write && sel_cmd && ones_written[pwm_pkg::CMD_SWSYNC];
  assign frc_ost_o = do_write && sel_cmd && ones_written[pwm_pkg::CMD_FRC_OST];
  assign frc_cbc_o = do_write && sel_cmd && ones_written[pwm_pkg::CMD_FRC_CBC];
  assign clr_ost_o = do_write && sel_status && ones_written[pwm_pkg::ST_OST];

  // -------------------------------------------------------------------------
  // Channel registers
  // -------------------------------------------------------------------------
  pwm_pkg::ch_ctrl_t  [NUM_CH-1:0] ch_ctrl_q;
  pwm_pkg::aq_ctrl_t  [NUM_CH-1:0] aq_a_q;
  pwm_pkg::aq_ctrl_t  [NUM_CH-1:0] aq_b_q;
  pwm_pkg::db_delay_t [NUM_CH-1:0] db_q;
  cmn_pkg::bus_data_t [NUM_CH-1:0] ch_rdata;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    logic write_ch;
    pwm_pkg::db_delay_t db_merged;
    pwm_pkg::db_delay_t db_clamped;

    assign write_ch = do_write && ch_hit[ch];
    assign db_merged = pwm_pkg::db_delay_t'(merge(db_q[ch], wdata, wstrb, pwm_pkg::DB_WMASK));
    // The dead-band floor is a CFG safety value: software cannot go below it.
    assign db_clamped = '{
            rsvd_31_26: '0,
            fed: pwm_pkg::clamp_dead(db_merged.fed, MIN_DEAD),
            rsvd_15_10: '0,
            red: pwm_pkg::clamp_dead(db_merged.red, MIN_DEAD)
        };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ch_ctrl_q[ch] <= '0;
        aq_a_q[ch]    <= '0;
        aq_b_q[ch]    <= '0;
        db_q[ch]      <= DB_RESET;
      end else if (write_ch) begin
        if (sel_ch_ctrl) begin
          ch_ctrl_q[ch] <=
              pwm_pkg::ch_ctrl_t'(merge(ch_ctrl_q[ch], wdata, wstrb, pwm_pkg::CH_CTRL_WMASK));
        end
        if (sel_ch_aq_a) begin
          aq_a_q[ch] <= pwm_pkg::aq_ctrl_t
              '(merge(cmn_pkg::bus_data_t'(aq_a_q[ch]), wdata, wstrb, cmn_pkg::bus_data_t'('1)));
        end
        if (sel_ch_aq_b) begin
          aq_b_q[ch] <= pwm_pkg::aq_ctrl_t
              '(merge(cmn_pkg::bus_data_t'(aq_b_q[ch]), wdata, wstrb, cmn_pkg::bus_data_t'('1)));
        end
        if (sel_ch_db) begin
          db_q[ch] <= db_clamped;
        end
      end
    end

    assign cmpa_we_o[ch] = write_ch && sel_ch_cmpa;
    assign cmpb_we_o[ch] = write_ch && sel_ch_cmpb;
    assign cmpa_wdata_o[ch] = pwm_pkg::cnt_t'(merge(
        cmn_pkg::bus_data_t'(shadow_a_i[ch]), wdata, wstrb, pwm_pkg::CNT_WMASK
    ));
    assign cmpb_wdata_o[ch] = pwm_pkg::cnt_t'(merge(
        cmn_pkg::bus_data_t'(shadow_b_i[ch]), wdata, wstrb, pwm_pkg::CNT_WMASK
    ));

    assign loada_o[ch] = ch_ctrl_q[ch].loada;
    assign loadb_o[ch] = ch_ctrl_q[ch].loadb;
    assign db_dual_o[ch] = ch_ctrl_q[ch].db_dual;
    assign db_inv_o[ch] = ch_ctrl_q[ch].db_inv;
    assign db_src_o[ch] = ch_ctrl_q[ch].db_src;
    assign tz_hi_o[ch] = ch_ctrl_q[ch].tz_hi;
    assign tz_lo_o[ch] = ch_ctrl_q[ch].tz_lo;
    assign aq_a_o[ch] = aq_a_q[ch];
    assign aq_b_o[ch] = aq_b_q[ch];
    assign red_o[ch] = db_q[ch].red;
    assign fed_o[ch] = db_q[ch].fed;

    // Read data of this channel's block, 0 unless it is addressed.
    always_comb begin
      ch_rdata[ch] = '0;
      if (ch_hit[ch]) begin
        case (ch_offset)
          pwm_pkg::CH_CMPA:      ch_rdata[ch] = cmn_pkg::bus_data_t'(shadow_a_i[ch]);
          pwm_pkg::CH_CMPB:      ch_rdata[ch] = cmn_pkg::bus_data_t'(shadow_b_i[ch]);
          pwm_pkg::CH_CTRL:      ch_rdata[ch] = ch_ctrl_q[ch];
          pwm_pkg::CH_AQ_A:      ch_rdata[ch] = cmn_pkg::bus_data_t'(aq_a_q[ch]);
          pwm_pkg::CH_AQ_B:      ch_rdata[ch] = cmn_pkg::bus_data_t'(aq_b_q[ch]);
          pwm_pkg::CH_DB_DELAY:  ch_rdata[ch] = db_q[ch];
          pwm_pkg::CH_CMP_ACT:   ch_rdata[ch] = {cmpb_i[ch], cmpa_i[ch]};
          pwm_pkg::CH_OUT_STATE: ch_rdata[ch] = cmn_pkg::bus_data_t'(out_state_i[ch]);
          default:               ch_rdata[ch] = '0;
        endcase
      end
    end
  end

  // -------------------------------------------------------------------------
  // Read mux and response
  // -------------------------------------------------------------------------
  cmn_pkg::bus_data_t rdata;
  cmn_pkg::bus_data_t global_rdata;
  cmn_pkg::bus_data_t tz_state;
  logic rsp_valid_q;
  logic rsp_error_q;
  cmn_pkg::bus_data_t rsp_rdata_q;

  always_comb begin
    tz_state = '0;
    tz_state[pwm_pkg::TZS_OST] = ost_i;
    tz_state[pwm_pkg::TZS_CBC] = cbc_i;
    tz_state[pwm_pkg::TZS_TRIP] = trip_i;
    tz_state[pwm_pkg::TZS_SYNC_LSB+:NUM_TRIP] = trip_sync_i;
    tz_state[pwm_pkg::TZS_HIT_LSB+:NUM_TRIP] = hit_i;
  end

  always_comb begin
    global_rdata = '0;
    case (1'b1)
      sel_id:                  global_rdata = ID_VALUE;
      sel_ctrl:                global_rdata = ctrl_q;
      sel_period:              global_rdata = cmn_pkg::bus_data_t'(prd_shadow_i);
      sel_phase:               global_rdata = cmn_pkg::bus_data_t'(phase_q);
      sel_count:               global_rdata = cmn_pkg::bus_data_t'({dir_i, cnt_i});
      sel_period_act:          global_rdata = cmn_pkg::bus_data_t'(prd_i);
      sel_status:              global_rdata = status_view;
      sel_irq_en:              global_rdata = irq_en_q;
      sel_tz_sel:              global_rdata = tz_sel_q;
      sel_tz_filt:             global_rdata = cmn_pkg::bus_data_t'(filt_q);
      sel_tz_state:            global_rdata = tz_state;
      sel_soc[pwm_pkg::SOC_A]: global_rdata = soc_q[pwm_pkg::SOC_A];
      sel_soc[pwm_pkg::SOC_B]: global_rdata = soc_q[pwm_pkg::SOC_B];
      default:                 global_rdata = '0;
    endcase
  end

  always_comb begin
    rdata = global_rdata;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      rdata = rdata | ch_rdata[ch];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_valid_q <= req_i.valid;
      rsp_error_q <= bad_access;
      rsp_rdata_q <= (req_i.valid && !req_i.write && !bad_access) ? rdata : '0;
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
    a_num_ch_range :
    assert (CFG.num_ch >= 1 && CFG.num_ch <= pwm_pkg::MAX_CH)
    else $fatal(1, "pwm_regs: CFG.num_ch must be 1 to %0d", pwm_pkg::MAX_CH);
    a_num_trip_range :
    assert (CFG.num_trip >= 1 && CFG.num_trip <= pwm_pkg::MAX_TRIP)
    else $fatal(1, "pwm_regs: CFG.num_trip must be 1 to %0d", pwm_pkg::MAX_TRIP);
    a_min_dead_range :
    assert (CFG.min_dead >= 1 && CFG.min_dead <= pwm_pkg::DEAD_MAX)
    else $fatal(1, "pwm_regs: CFG.min_dead must be 1 to %0d", pwm_pkg::DEAD_MAX);
  end

  // verilog_format: off
  // One response per request, in the next cycle; data only on a good read.
  a_response_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> rsp_o.valid == $past(req_i.valid))
  else $error("pwm_regs: response not exactly one cycle after its request");

  a_rdata_only_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.valid && rsp_o.error |-> rsp_o.rdata == '0)
  else $error("pwm_regs: read data on an error response");

  // The stored dead-band delays never go below the floor.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_db_floor
    a_db_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      db_q[ch].red >= MIN_DEAD && db_q[ch].fed >= MIN_DEAD)
    else $error("pwm_regs: dead-band delay below CFG.min_dead");
  end

  // Locked trip enables never clear.
  a_trip_lock_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cmn_pkg::bus_data_t'(tz_sel_q) & TZ_SEL_FLOOR) == TZ_SEL_FLOOR)
  else $error("pwm_regs: a locked trip enable was cleared");

  // An error changes no register.
  a_error_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bad_access |=> $stable(ctrl_q) && $stable(phase_q) && $stable(irq_en_q) &&
      $stable(tz_sel_q) && $stable(filt_q) && $stable(soc_q) && $stable(ch_ctrl_q) &&
      $stable(aq_a_q) && $stable(aq_b_q) && $stable(db_q))
  else $error("pwm_regs: a bus error changed a register");
  // verilog_format: on
`endif

endmodule
