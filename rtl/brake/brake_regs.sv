// Brake register block: bus decode, the timing registers held once per
// channel and clamped into their CFG floors and ceilings, lock, keyed
// clear, sticky status, interrupt; every response one cycle later.
module brake_regs #(
    parameter brake_pkg::brake_cfg_t CFG = brake_pkg::BRAKE_CFG_DEFAULT,
    parameter type reg_req_t = cmn_pkg::reg_req_t,
    parameter type reg_rsp_t = cmn_pkg::reg_rsp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  reg_req_t                                    req_i,
    output reg_rsp_t                                    rsp_o,
    input  logic               [ brake_pkg::NUM_CH-1:0] engage_i,
    input  brake_pkg::cause_t                           det_i,
    input  brake_pkg::cause_t                           cause_i,
    input  logic               [brake_pkg::STATE_W-1:0] state_i,
    output brake_pkg::timing_t                          timing_a_o,
    output brake_pkg::timing_t                          timing_b_o,
    output brake_pkg::time_t                            hb_timeout_o,
    output logic                                        cfg_mismatch_o,
    output logic                                        clear_o,
    output logic                                        irq_o
);

  localparam brake_pkg::timing_t TIMING_RESET = brake_pkg::timing_reset(CFG);
  localparam int unsigned WORD_LSB = 2;  // byte address bits below a word
  localparam int unsigned BYTE_W = 8;  // bits under one write strobe
  localparam cmn_pkg::bus_strb_t ALL_STROBES = '1;

  typedef logic [cmn_pkg::BUS_ADDR_W-1:WORD_LSB] word_addr_t;

  // -------------------------------------------------------------------------
  // Decode and bus errors
  // -------------------------------------------------------------------------
  word_addr_t         word_addr;
  logic               sel_id;
  logic               sel_ctrl;
  logic               sel_status;
  logic               sel_irq_en;
  logic               sel_cause;
  logic               sel_state;
  logic               sel_clear;
  logic               sel_disc;
  logic               sel_settle;
  logic               sel_pullin;
  logic               sel_step;
  logic               sel_duty;
  logic               sel_tp_period;
  logic               sel_tp_width;
  logic               sel_hb;
  logic               sel_timing;
  logic               mapped;
  logic               read_only;
  logic               lockable;
  logic               is_write;
  logic               key_ok;
  logic               bad_access;
  logic               do_write;
  logic               lock_q;
  cmn_pkg::bus_data_t wdata;
  cmn_pkg::bus_strb_t wstrb;
  cmn_pkg::bus_data_t strobe_bits;
  cmn_pkg::bus_data_t ones_written;

  // Word offsets of the registers.
  localparam word_addr_t W_ID = brake_pkg::REG_ID[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_CTRL = brake_pkg::REG_CTRL[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_STATUS = brake_pkg::REG_STATUS[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_IRQ_EN = brake_pkg::REG_IRQ_EN[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_CAUSE = brake_pkg::REG_CAUSE[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_STATE = brake_pkg::REG_STATE[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_CLEAR = brake_pkg::REG_CLEAR[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_DISC = brake_pkg::REG_DISC_TIME[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_SETTLE = brake_pkg::REG_SETTLE_TIME[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_PULLIN = brake_pkg::REG_PULLIN_TIME[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_STEP = brake_pkg::REG_HOLD_STEP[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_DUTY = brake_pkg::REG_HOLD_DUTY[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_TP_PERIOD = brake_pkg::REG_TP_PERIOD[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_TP_WIDTH = brake_pkg::REG_TP_WIDTH[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  localparam word_addr_t W_HB = brake_pkg::REG_HB_TIMEOUT[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];

  // Floors and ceilings of the clamps, as register values.
  localparam brake_pkg::time_t DISC_MIN = brake_pkg::time_t'(CFG.disc_min);
  localparam brake_pkg::time_t DISC_MAX = brake_pkg::time_t'(CFG.disc_max);
  localparam brake_pkg::time_t SETTLE_MIN = brake_pkg::time_t'(CFG.settle_min);
  localparam brake_pkg::time_t SETTLE_MAX = brake_pkg::time_t'(CFG.settle_max);
  localparam brake_pkg::time_t PULLIN_MIN = brake_pkg::time_t'(CFG.pullin_min);
  localparam brake_pkg::time_t PULLIN_MAX = brake_pkg::time_t'(CFG.pullin_max);
  localparam brake_pkg::time_t STEP_MIN = brake_pkg::time_t'(CFG.step_min);
  localparam brake_pkg::time_t STEP_MAX = brake_pkg::time_t'(CFG.step_max);
  localparam brake_pkg::time_t DUTY_MIN = brake_pkg::time_t'(CFG.duty_min);
  localparam brake_pkg::time_t DUTY_MAX = brake_pkg::time_t'(CFG.duty_max);
  localparam brake_pkg::time_t TP_PERIOD_MIN = brake_pkg::time_t'(CFG.tp_period_min);
  localparam brake_pkg::time_t TP_PERIOD_MAX = brake_pkg::time_t'(CFG.tp_period_max);
  localparam brake_pkg::time_t TP_WIDTH_MIN = brake_pkg::time_t'(CFG.tp_width_min);
  localparam brake_pkg::time_t TP_WIDTH_MAX = brake_pkg::time_t'(CFG.tp_width_max);
  localparam brake_pkg::time_t HB_MIN = brake_pkg::time_t'(CFG.hb_min);
  localparam brake_pkg::time_t HB_MAX = brake_pkg::time_t'(CFG.hb_max);

  assign word_addr = req_i.addr[cmn_pkg::BUS_ADDR_W-1:WORD_LSB];
  assign sel_id = (word_addr == W_ID);
  assign sel_ctrl = (word_addr == W_CTRL);
  assign sel_status = (word_addr == W_STATUS);
  assign sel_irq_en = (word_addr == W_IRQ_EN);
  assign sel_cause = (word_addr == W_CAUSE);
  assign sel_state = (word_addr == W_STATE);
  assign sel_clear = (word_addr == W_CLEAR);
  assign sel_disc = (word_addr == W_DISC);
  assign sel_settle = (word_addr == W_SETTLE);
  assign sel_pullin = (word_addr == W_PULLIN);
  assign sel_step = (word_addr == W_STEP);
  assign sel_duty = (word_addr == W_DUTY);
  assign sel_tp_period = (word_addr == W_TP_PERIOD);
  assign sel_tp_width = (word_addr == W_TP_WIDTH);
  assign sel_hb = (word_addr == W_HB);

  assign sel_timing = sel_disc || sel_settle || sel_pullin || sel_step || sel_duty ||
      sel_tp_period || sel_tp_width;
  assign mapped = sel_id || sel_ctrl || sel_status || sel_irq_en || sel_cause || sel_state ||
      sel_clear || sel_timing || sel_hb;
  assign read_only = sel_id || sel_cause || sel_state;
  assign lockable = sel_ctrl || sel_timing || sel_hb;
  assign is_write = req_i.valid && req_i.write;

  assign wdata = req_i.wdata;
  assign wstrb = req_i.wstrb;
  assign key_ok = (wstrb == ALL_STROBES) && (wdata == brake_pkg::CLEAR_KEY);

  // A clear with a bad key, or while a command asks for release, is refused.
  assign bad_access = req_i.valid && (!mapped ||
      (is_write && read_only) ||
      (is_write && lockable && lock_q) ||
      (is_write && sel_clear && !(key_ok && (&engage_i))));
  assign do_write = is_write && !bad_access;
  assign clear_o = do_write && sel_clear;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < cmn_pkg::BUS_STRB_W; byte_idx++) begin
      strobe_bits[byte_idx*BYTE_W+:BYTE_W] = {BYTE_W{wstrb[byte_idx]}};
    end
  end
  // Bits written as 1 under a strobe: the write-one-to-clear and set bits.
  assign ones_written = wdata & strobe_bits;

  function automatic cmn_pkg::bus_data_t merge(
      cmn_pkg::bus_data_t current, cmn_pkg::bus_data_t new_data, cmn_pkg::bus_strb_t strobes,
      cmn_pkg::bus_data_t mask);
    return cmn_pkg::apply_strobes(current, new_data, strobes) & mask;
  endfunction

  // A strobed write of a time field, clamped into [floor, ceiling].
  function automatic brake_pkg::time_t write_time(
      brake_pkg::time_t current, cmn_pkg::bus_data_t new_data, cmn_pkg::bus_strb_t strobes,
      brake_pkg::time_t floor_value, brake_pkg::time_t ceiling_value);
    brake_pkg::time_t merged;
    merged = brake_pkg::time_t
        '(cmn_pkg::apply_strobes(cmn_pkg::bus_data_t'(current), new_data, strobes));
    return brake_pkg::clamp_time(merged, floor_value, ceiling_value);
  endfunction

  // -------------------------------------------------------------------------
  // Timing registers: one copy per channel, each written from its own value
  // -------------------------------------------------------------------------
  brake_pkg::timing_t [brake_pkg::NUM_CH-1:0] timing_q;

  for (genvar ch = 0; ch < brake_pkg::NUM_CH; ch++) begin : g_copy
    brake_pkg::time_t step_merged;
    brake_pkg::time_t duty_merged;

    assign step_merged = brake_pkg::time_t'(merge(
        cmn_pkg::bus_data_t'(timing_q[ch].hold_step), wdata, wstrb, brake_pkg::STEP_WMASK
    ));
    assign duty_merged = brake_pkg::time_t'(merge(
        cmn_pkg::bus_data_t'(timing_q[ch].hold_duty), wdata, wstrb, brake_pkg::DUTY_WMASK
    ));

    // Twin copies: keep stops synthesis from merging them into one register.
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timing_q[ch] <= TIMING_RESET;
      end else if (do_write) begin
        if (sel_disc) begin
          timing_q[ch].disc <= write_time(timing_q[ch].disc, wdata, wstrb, DISC_MIN, DISC_MAX);
        end
        if (sel_settle) begin
          timing_q[ch].settle <=
              write_time(timing_q[ch].settle, wdata, wstrb, SETTLE_MIN, SETTLE_MAX);
        end
        if (sel_pullin) begin
          timing_q[ch].pullin <=
              write_time(timing_q[ch].pullin, wdata, wstrb, PULLIN_MIN, PULLIN_MAX);
        end
        if (sel_step) begin
          timing_q[ch].hold_step <=
              brake_pkg::step_t'(brake_pkg::clamp_time(step_merged, STEP_MIN, STEP_MAX));
        end
        if (sel_duty) begin
          timing_q[ch].hold_duty <=
              brake_pkg::duty_t'(brake_pkg::clamp_time(duty_merged, DUTY_MIN, DUTY_MAX));
        end
        if (sel_tp_period) begin
          timing_q[ch].tp_period <=
              write_time(timing_q[ch].tp_period, wdata, wstrb, TP_PERIOD_MIN, TP_PERIOD_MAX);
        end
        if (sel_tp_width) begin
          timing_q[ch].tp_width <=
              write_time(timing_q[ch].tp_width, wdata, wstrb, TP_WIDTH_MIN, TP_WIDTH_MAX);
        end
      end
    end
  end

  assign timing_a_o     = timing_q[brake_pkg::CH_A];
  assign timing_b_o     = timing_q[brake_pkg::CH_B];
  assign cfg_mismatch_o = (timing_q[brake_pkg::CH_A] != timing_q[brake_pkg::CH_B]);

  // -------------------------------------------------------------------------
  // Heartbeat timeout, lock, interrupt enables, status, interrupt
  // -------------------------------------------------------------------------
  brake_pkg::time_t  hb_timeout_q;
  brake_pkg::cause_t irq_en_q;
  brake_pkg::cause_t status_q;
  brake_pkg::cause_t status_clr;
  logic              irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hb_timeout_q <= brake_pkg::time_t'(CFG.hb_reset);
      lock_q       <= 1'b0;
      irq_en_q     <= '0;
    end else if (do_write) begin
      if (sel_hb) begin
        hb_timeout_q <= write_time(hb_timeout_q, wdata, wstrb, HB_MIN, HB_MAX);
      end
      if (sel_ctrl && ones_written[brake_pkg::CTRL_LOCK]) begin
        lock_q <= 1'b1;
      end
      if (sel_irq_en) begin
        irq_en_q <= brake_pkg::cause_t
            '(merge(cmn_pkg::bus_data_t'(irq_en_q), wdata, wstrb, brake_pkg::CAUSE_MASK));
      end
    end
  end

  // Sticky detections; a set wins over a clear in the same cycle.
  assign status_clr = (do_write && sel_status) ?
      brake_pkg::cause_t'(ones_written[brake_pkg::CAUSE_W-1:0]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= brake_pkg::CAUSE_RESET;
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clr) | det_i;
      irq_q    <= |(status_q & irq_en_q);
    end
  end

  assign hb_timeout_o = hb_timeout_q;
  assign irq_o        = irq_q;

  // -------------------------------------------------------------------------
  // Read mux and response
  // -------------------------------------------------------------------------
  cmn_pkg::bus_data_t rdata;
  logic               rsp_valid_q;
  logic               rsp_error_q;
  cmn_pkg::bus_data_t rsp_rdata_q;
  brake_pkg::timing_t timing_view;

  assign timing_view = timing_q[brake_pkg::CH_A];

  always_comb begin
    rdata = '0;
    case (1'b1)
      sel_id:        rdata = brake_pkg::ID_VALUE;
      sel_ctrl:      rdata = cmn_pkg::bus_data_t'(lock_q);
      sel_status:    rdata = cmn_pkg::bus_data_t'(status_q);
      sel_irq_en:    rdata = cmn_pkg::bus_data_t'(irq_en_q);
      sel_cause:     rdata = cmn_pkg::bus_data_t'(cause_i);
      sel_state:     rdata = cmn_pkg::bus_data_t'({lock_q, state_i[14:0]});
      sel_disc:      rdata = cmn_pkg::bus_data_t'(timing_view.disc);
      sel_settle:    rdata = cmn_pkg::bus_data_t'(timing_view.settle);
      sel_pullin:    rdata = cmn_pkg::bus_data_t'(timing_view.pullin);
      sel_step:      rdata = cmn_pkg::bus_data_t'(timing_view.hold_step);
      sel_duty:      rdata = cmn_pkg::bus_data_t'(timing_view.hold_duty);
      sel_tp_period: rdata = cmn_pkg::bus_data_t'(timing_view.tp_period);
      sel_tp_width:  rdata = cmn_pkg::bus_data_t'(timing_view.tp_width);
      sel_hb:        rdata = cmn_pkg::bus_data_t'(hb_timeout_q);
      default:       rdata = '0;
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
      rsp_rdata_q <= (req_i.valid && !req_i.write && !bad_access) ? rdata : '0;
    end
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = rsp_valid_q;
    rsp_o.rdata = rsp_rdata_q;
    rsp_o.error = rsp_error_q;
  end

  // A CFG that breaks the safety-floor rules stops elaboration in every
  // tool, synthesis included: the flow never builds such a block.
  if (!brake_pkg::brake_cfg_ok(CFG)) begin : g_cfg_bad
    $fatal(1, "brake_regs: CFG breaks the rules of brake_pkg::brake_cfg_ok");
  end

`ifndef SYNTHESIS
  // verilog_format: off
  a_response_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> rsp_o.valid == $past(req_i.valid))
  else $error("brake_regs: response not exactly one cycle after its request");

  a_rdata_only_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.valid && rsp_o.error |-> rsp_o.rdata == '0)
  else $error("brake_regs: read data on an error response");

  // A clear is accepted only while both views show both commands at engage.
  a_clear_only_engaged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_o |-> &engage_i)
  else $error("brake_regs: clear accepted while a command asks for release");

  // The stored values stay inside their floors and ceilings.
  for (genvar ch = 0; ch < brake_pkg::NUM_CH; ch++) begin : g_clamp
    a_timing_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      timing_q[ch].disc >= DISC_MIN && timing_q[ch].disc <= DISC_MAX &&
      timing_q[ch].settle >= SETTLE_MIN && timing_q[ch].settle <= SETTLE_MAX &&
      timing_q[ch].pullin >= PULLIN_MIN && timing_q[ch].pullin <= PULLIN_MAX &&
      brake_pkg::time_t'(timing_q[ch].hold_step) >= STEP_MIN &&
      brake_pkg::time_t'(timing_q[ch].hold_duty) >= DUTY_MIN &&
      brake_pkg::time_t'(timing_q[ch].hold_duty) <= DUTY_MAX &&
      timing_q[ch].tp_period >= TP_PERIOD_MIN &&
      timing_q[ch].tp_period <= TP_PERIOD_MAX &&
      timing_q[ch].tp_width >= TP_WIDTH_MIN && timing_q[ch].tp_width <= TP_WIDTH_MAX)
    else $error("brake_regs: a timing register outside its CFG floor or ceiling");

    // The step ceiling needs a check only below the field's own maximum.
    if (CFG.step_max < brake_pkg::STEP_MAX) begin : g_step_ceiling
      a_step_ceiling :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        brake_pkg::time_t'(timing_q[ch].hold_step) <= STEP_MAX)
      else $error("brake_regs: HOLD_STEP above its CFG ceiling");
    end
  end

  a_hb_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hb_timeout_q >= HB_MIN && hb_timeout_q <= HB_MAX)
  else $error("brake_regs: HB_TIMEOUT outside its CFG floor or ceiling");

  a_locked_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lock_q |=> $stable(timing_q) && $stable(hb_timeout_q) && lock_q)
  else $error("brake_regs: a locked register changed");
  // verilog_format: on
`endif

endmodule
