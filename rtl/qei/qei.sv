// qei: quadrature encoder interface. Encoder lines through synchronizer,
// conditioning and glitch filter to the decoder, position counter, index,
// compare and velocity units; registers on the common register bus.
module qei #(
    parameter qei_pkg::qei_cfg_t CFG = qei_pkg::QEI_CFG_DEFAULT,
    parameter type reg_req_t = qei_pkg::reg_req_t,
    parameter type reg_rsp_t = qei_pkg::reg_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     enc_a_i,
    input  logic     enc_b_i,
    input  logic     enc_z_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    output logic     irq_o,
    output logic     cmp_o
);

  logic                      rst_sync_n;

  qei_pkg::pins_t            pins;
  qei_pkg::pins_t            invert;
  qei_pkg::pins_t            cond;
  qei_pkg::pins_t            filtered;

  qei_pkg::ctrl_t            ctrl;
  qei_pkg::filt_t            filt;
  qei_pkg::pos_t             max_pos;
  qei_pkg::cmp_pw_t          cmp_pw;
  logic               [31:0] ut_period;
  qei_pkg::cap_ctrl_t        cap_ctrl;

  logic                      count_up;
  logic                      count_dn;
  logic                      phase_err;

  qei_pkg::pos_t             pos;
  qei_pkg::pos_t             through;
  logic                      dir;
  logic                      dir_next;
  logic                      ovf;
  logic                      unf;
  logic                      dir_chg;
  logic                      load;
  qei_pkg::pos_t             load_value;

  logic                      idx_reset;
  logic                      idx_evt;
  logic                      idx_err;
  qei_pkg::pos_t             idx_pos;
  qei_pkg::reg_t             idx_info;
  logic                      arm;

  qei_pkg::pos_t             cmp_value;
  qei_pkg::pos_t             shadow;
  logic                      cmp_pending;
  logic                      match;
  logic                      shadow_write;
  qei_pkg::pos_t             shadow_value;

  qei_pkg::pos_t             ut_pos;
  qei_pkg::reg_t             ut_delta;
  logic                      timeout;
  qei_pkg::reg_t             cap;
  logic                      capture;
  logic                      cap_overflow;

  qei_pkg::status_t          events;
  qei_pkg::state_t           state;

  cmn_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  always_comb begin
    pins                   = '0;
    pins[qei_pkg::PIN_A]   = enc_a_i;
    pins[qei_pkg::PIN_B]   = enc_b_i;
    pins[qei_pkg::PIN_Z]   = enc_z_i;
    invert                 = '0;
    invert[qei_pkg::PIN_A] = ctrl.inv_a;
    invert[qei_pkg::PIN_B] = ctrl.inv_b;
    invert[qei_pkg::PIN_Z] = ctrl.inv_z;
  end

  qei_input_cond #(
      .PIN_IDLE(CFG.pin_idle)
  ) u_input_cond (
      .clk_i   (clk_i),
      .rst_ni  (rst_sync_n),
      .pins_i  (pins),
      .invert_i(invert),
      .swap_i  (ctrl.swap),
      .cond_o  (cond)
  );

  for (genvar pin = 0; pin < qei_pkg::NUM_PINS; pin++) begin : g_filter
    qei_filter #(
        .RESET_LEVEL(CFG.pin_idle[pin])
    ) u_filter (
        .clk_i  (clk_i),
        .rst_ni (rst_sync_n),
        .level_i(cond[pin]),
        .presc_i(filt.presc),
        .depth_i(filt.depth),
        .level_o(filtered[pin])
    );
  end

  qei_decoder #(
      .IDLE_AB({CFG.pin_idle[qei_pkg::PIN_B], CFG.pin_idle[qei_pkg::PIN_A]})
  ) u_decoder (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .a_i        (filtered[qei_pkg::PIN_A]),
      .b_i        (filtered[qei_pkg::PIN_B]),
      .mode_i     (ctrl.mode),
      .enable_i   (ctrl.en),
      .count_up_o (count_up),
      .count_dn_o (count_dn),
      .phase_err_o(phase_err)
  );

  qei_index u_index (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .a_i        (filtered[qei_pkg::PIN_A]),
      .b_i        (filtered[qei_pkg::PIN_B]),
      .z_i        (filtered[qei_pkg::PIN_Z]),
      .enable_i   (ctrl.en),
      .gate_en_i  (ctrl.gate_en),
      .gate_a_i   (ctrl.gate_a),
      .gate_b_i   (ctrl.gate_b),
      .rmode_i    (ctrl.rmode),
      .arm_i      (arm),
      .through_i  (through),
      .dir_next_i (dir_next),
      .max_i      (max_pos),
      .idx_reset_o(idx_reset),
      .idx_evt_o  (idx_evt),
      .idx_err_o  (idx_err),
      .idx_pos_o  (idx_pos),
      .idx_info_o (idx_info)
  );

  qei_counter u_counter (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .count_up_i  (count_up),
      .count_dn_i  (count_dn),
      .rmode_i     (ctrl.rmode),
      .max_i       (max_pos),
      .idx_reset_i (idx_reset),
      .load_i      (load),
      .load_value_i(load_value),
      .pos_o       (pos),
      .through_o   (through),
      .dir_o       (dir),
      .dir_next_o  (dir_next),
      .ovf_o       (ovf),
      .unf_o       (unf),
      .dir_chg_o   (dir_chg)
  );

  qei_compare u_compare (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .pos_i         (pos),
      .enable_i      (ctrl.cmp_en),
      .shadow_mode_i (ctrl.cmp_shd),
      .shadow_write_i(shadow_write),
      .shadow_value_i(shadow_value),
      .width_i       (cmp_pw),
      .cmp_o         (cmp_value),
      .shadow_o      (shadow),
      .pending_o     (cmp_pending),
      .match_o       (match),
      .pulse_o       (cmp_o)
  );

  qei_unit_timer u_unit_timer (
      .clk_i     (clk_i),
      .rst_ni    (rst_sync_n),
      .pos_i     (pos),
      .count_up_i(count_up),
      .count_dn_i(count_dn),
      .enable_i  (ctrl.ut_en),
      .period_i  (ut_period),
      .ut_pos_o  (ut_pos),
      .ut_delta_o(ut_delta),
      .timeout_o (timeout)
  );

  qei_capture u_capture (
      .clk_i     (clk_i),
      .rst_ni    (rst_sync_n),
      .count_up_i(count_up),
      .count_dn_i(count_dn),
      .dir_chg_i (dir_chg),
      .enable_i  (ctrl.cap_en),
      .clk_ps_i  (cap_ctrl.clk_ps),
      .edge_ps_i (cap_ctrl.edge_ps),
      .cap_o     (cap),
      .capture_o (capture),
      .overflow_o(cap_overflow)
  );

  always_comb begin
    events           = '0;
    events.idx       = idx_evt;
    events.idx_err   = idx_err;
    events.phase_err = phase_err;
    events.ovf       = ovf;
    events.unf       = unf;
    events.cmp       = match;
    events.uto       = timeout;
    events.cap       = capture;
    events.cap_ovf   = cap_overflow;
    events.dir_chg   = dir_chg;
    state            = '0;
    state.a          = filtered[qei_pkg::PIN_A];
    state.b          = filtered[qei_pkg::PIN_B];
    state.z          = filtered[qei_pkg::PIN_Z];
    state.dir        = dir;
    state.cmp_pend   = cmp_pending;
  end

  qei_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .events_i      (events),
      .pos_i         (pos),
      .cmp_i         (cmp_value),
      .shadow_i      (shadow),
      .idx_pos_i     (idx_pos),
      .idx_info_i    (idx_info),
      .ut_pos_i      (ut_pos),
      .ut_delta_i    (ut_delta),
      .cap_i         (cap),
      .state_i       (state),
      .ctrl_o        (ctrl),
      .filt_o        (filt),
      .max_o         (max_pos),
      .cmp_pw_o      (cmp_pw),
      .ut_period_o   (ut_period),
      .cap_ctrl_o    (cap_ctrl),
      .load_o        (load),
      .load_value_o  (load_value),
      .shadow_write_o(shadow_write),
      .shadow_value_o(shadow_value),
      .arm_o         (arm),
      .irq_o         (irq_o)
  );

`ifndef SYNTHESIS
  // Outputs are quiet in reset.
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_sync_n |-> !irq_o && !cmp_o && !reg_rsp_o.valid)
  else $error("qei: output active in reset");

  // The position moves only by a count, a load or an index reset.
  a_position_cause :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) $changed(
      pos
  ) |-> $past(
      count_up || count_dn || idx_reset
  ) || $past(
      load, 2
  ))
  else $error("qei: position moved without a cause");
`endif

endmodule
