// PWM generator with dead time and shoot-through interlock: one time base,
// CFG.num_ch channel pairs (compare, action qualifier, dead band, interlock),
// trip zones, ADC start-of-conversion events and the register bus.
module pwm #(
    parameter pwm_pkg::pwm_cfg_t CFG = pwm_pkg::PWM_CFG_DEFAULT,
    parameter type reg_req_t = cmn_pkg::reg_req_t,
    parameter type reg_rsp_t = cmn_pkg::reg_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  reg_req_t                        reg_req_i,
    output reg_rsp_t                        reg_rsp_o,
    input  logic     [    CFG.num_trip-1:0] trip_i,
    input  logic                            sync_i,
    output logic                            sync_o,
    output logic     [      CFG.num_ch-1:0] pwm_hi_o,
    output logic     [      CFG.num_ch-1:0] pwm_lo_o,
    output logic     [pwm_pkg::NUM_SOC-1:0] soc_o,
    output logic                            irq_o
);

  localparam int unsigned NUM_CH = CFG.num_ch;
  localparam int unsigned NUM_TRIP = CFG.num_trip;

  logic rst_n;

  // Configuration from the registers.
  logic en;
  pwm_pkg::cnt_mode_e mode;
  logic lock;
  logic prd_imm;
  logic phsen;
  pwm_pkg::dir_e phsdir;
  logic oe;
  pwm_pkg::synco_sel_e synco_sel;
  pwm_pkg::presc_t prescale;
  pwm_pkg::cnt_t phase;
  logic prd_we;
  pwm_pkg::cnt_t prd_wdata;
  logic swsync;
  logic [NUM_CH-1:0] cmpa_we;
  logic [NUM_CH-1:0] cmpb_we;
  pwm_pkg::cnt_t [NUM_CH-1:0] cmpa_wdata;
  pwm_pkg::cnt_t [NUM_CH-1:0] cmpb_wdata;
  pwm_pkg::load_mode_e [NUM_CH-1:0] loada;
  pwm_pkg::load_mode_e [NUM_CH-1:0] loadb;
  logic [NUM_CH-1:0] db_dual;
  logic [NUM_CH-1:0] db_inv;
  logic [NUM_CH-1:0] db_src;
  pwm_pkg::trip_act_e [NUM_CH-1:0] tz_hi;
  pwm_pkg::trip_act_e [NUM_CH-1:0] tz_lo;
  pwm_pkg::aq_ctrl_t [NUM_CH-1:0] aq_a_cfg;
  pwm_pkg::aq_ctrl_t [NUM_CH-1:0] aq_b_cfg;
  pwm_pkg::dead_t [NUM_CH-1:0] red;
  pwm_pkg::dead_t [NUM_CH-1:0] fed;
  logic [NUM_TRIP-1:0] ost_en;
  logic [NUM_TRIP-1:0] cbc_en;
  logic [NUM_TRIP-1:0] async_en;
  pwm_pkg::filt_t filt;
  logic frc_ost;
  logic frc_cbc;
  logic clr_ost;
  pwm_pkg::cnt_t [pwm_pkg::NUM_SOC-1:0] soc_val;
  pwm_pkg::soc_dir_e [pwm_pkg::NUM_SOC-1:0] soc_dir;
  pwm_pkg::soc_n_t [pwm_pkg::NUM_SOC-1:0] soc_n;
  logic [pwm_pkg::NUM_SOC-1:0] soc_we;
  logic [pwm_pkg::NUM_SOC-1:0] soc_fire;

  // Time base, channels, trip.
  pwm_pkg::cnt_t cnt;
  pwm_pkg::dir_e dir;
  pwm_pkg::cnt_t prd;
  pwm_pkg::cnt_t prd_shadow;
  pwm_pkg::tb_evt_t tb_evt;
  pwm_pkg::cmp_evt_t [NUM_CH-1:0] cmp_evt;
  pwm_pkg::cnt_t [NUM_CH-1:0] cmpa;
  pwm_pkg::cnt_t [NUM_CH-1:0] cmpb;
  pwm_pkg::cnt_t [NUM_CH-1:0] shadow_a;
  pwm_pkg::cnt_t [NUM_CH-1:0] shadow_b;
  logic [NUM_CH-1:0] aq_a;
  logic [NUM_CH-1:0] aq_b;
  logic [NUM_CH-1:0] db_hi;
  logic [NUM_CH-1:0] db_lo;
  logic [NUM_CH-1:0] req_hi;
  logic [NUM_CH-1:0] req_lo;
  logic [NUM_CH-1:0] hi_q;
  logic [NUM_CH-1:0] lo_q;
  logic [NUM_CH-1:0] suppress;
  pwm_pkg::out_state_t [NUM_CH-1:0] out_state;
  logic trip;
  logic ost;
  logic cbc;
  logic cbc_set;
  logic [NUM_TRIP-1:0] trip_sync;
  logic [NUM_TRIP-1:0] trip_hit;
  logic async_trip;

  cmn_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  pwm_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .req_i       (reg_req_i),
      .rsp_o       (reg_rsp_o),
      .en_o        (en),
      .mode_o      (mode),
      .lock_o      (lock),
      .prd_imm_o   (prd_imm),
      .phsen_o     (phsen),
      .phsdir_o    (phsdir),
      .oe_o        (oe),
      .synco_sel_o (synco_sel),
      .prescale_o  (prescale),
      .phase_o     (phase),
      .prd_we_o    (prd_we),
      .prd_wdata_o (prd_wdata),
      .prd_shadow_i(prd_shadow),
      .prd_i       (prd),
      .cnt_i       (cnt),
      .dir_i       (dir),
      .swsync_o    (swsync),
      .cmpa_we_o   (cmpa_we),
      .cmpa_wdata_o(cmpa_wdata),
      .cmpb_we_o   (cmpb_we),
      .cmpb_wdata_o(cmpb_wdata),
      .shadow_a_i  (shadow_a),
      .shadow_b_i  (shadow_b),
      .cmpa_i      (cmpa),
      .cmpb_i      (cmpb),
      .loada_o     (loada),
      .loadb_o     (loadb),
      .db_dual_o   (db_dual),
      .db_inv_o    (db_inv),
      .db_src_o    (db_src),
      .tz_hi_o     (tz_hi),
      .tz_lo_o     (tz_lo),
      .aq_a_o      (aq_a_cfg),
      .aq_b_o      (aq_b_cfg),
      .red_o       (red),
      .fed_o       (fed),
      .out_state_i (out_state),
      .ost_en_o    (ost_en),
      .cbc_en_o    (cbc_en),
      .async_en_o  (async_en),
      .filt_o      (filt),
      .frc_ost_o   (frc_ost),
      .frc_cbc_o   (frc_cbc),
      .clr_ost_o   (clr_ost),
      .ost_i       (ost),
      .cbc_i       (cbc),
      .trip_i      (trip),
      .trip_sync_i (trip_sync),
      .hit_i       (trip_hit),
      .soc_val_o   (soc_val),
      .soc_dir_o   (soc_dir),
      .soc_n_o     (soc_n),
      .soc_we_o    (soc_we),
      .zero_i      (tb_evt.zero),
      .period_i    (tb_evt.period),
      .cbc_set_i   (cbc_set),
      .soc_i       (soc_fire),
      .ilk_i       (suppress),
      .irq_o       (irq_o)
  );

  pwm_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .en_i        (en),
      .mode_i      (mode),
      .lock_i      (lock),
      .prd_imm_i   (prd_imm),
      .phsen_i     (phsen),
      .phsdir_i    (phsdir),
      .synco_sel_i (synco_sel),
      .prescale_i  (prescale),
      .phase_i     (phase),
      .prd_we_i    (prd_we),
      .prd_wdata_i (prd_wdata),
      .sync_async_i(sync_i),
      .swsync_i    (swsync),
      .cmpb0_evt_i (cmp_evt[0].cbu || cmp_evt[0].cbd),
      .cnt_o       (cnt),
      .dir_o       (dir),
      .prd_o       (prd),
      .prd_shadow_o(prd_shadow),
      .evt_o       (tb_evt),
      .sync_o      (sync_o)
  );

  pwm_trip #(
      .NUM_TRIP(NUM_TRIP)
  ) u_trip (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .trip_async_i(trip_i),
      .ost_en_i    (ost_en),
      .cbc_en_i    (cbc_en),
      .filt_i      (filt),
      .frc_ost_i   (frc_ost),
      .frc_cbc_i   (frc_cbc),
      .clr_ost_i   (clr_ost),
      .zero_i      (tb_evt.zero),
      .trip_o      (trip),
      .ost_o       (ost),
      .cbc_o       (cbc),
      .cbc_set_o   (cbc_set),
      .sync_o      (trip_sync),
      .hit_o       (trip_hit)
  );

  pwm_event u_event (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .soc_val_i(soc_val),
      .soc_dir_i(soc_dir),
      .soc_n_i  (soc_n),
      .soc_we_i (soc_we),
      .cnt_i    (cnt),
      .dir_i    (dir),
      .entry_i  (tb_evt.entry),
      .soc_o    (soc_o),
      .fire_o   (soc_fire)
  );

  // A side's request to its interlock under a trip: off, on, or its own
  // output register (hold); the spare code is off.
  function automatic logic trip_request(pwm_pkg::trip_act_e action, logic current);
    logic result;
    unique case (action)
      pwm_pkg::TZ_ON:        result = 1'b1;
      pwm_pkg::TZ_HOLD:      result = current;
      pwm_pkg::TZ_OFF:       result = 1'b0;
      pwm_pkg::TZ_OFF_SPARE: result = 1'b0;
    endcase
    return result;
  endfunction

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    pwm_compare u_compare (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .shadow_a_we_i   (cmpa_we[ch]),
        .shadow_a_wdata_i(cmpa_wdata[ch]),
        .shadow_b_we_i   (cmpb_we[ch]),
        .shadow_b_wdata_i(cmpb_wdata[ch]),
        .loada_i         (loada[ch]),
        .loadb_i         (loadb[ch]),
        .lock_i          (lock),
        .cnt_i           (cnt),
        .dir_i           (dir),
        .tb_evt_i        (tb_evt),
        .cmpa_o          (cmpa[ch]),
        .cmpb_o          (cmpb[ch]),
        .shadow_a_o      (shadow_a[ch]),
        .shadow_b_o      (shadow_b[ch]),
        .evt_o           (cmp_evt[ch])
    );

    pwm_action u_action (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .zero_i   (tb_evt.zero),
        .period_i (tb_evt.period),
        .cmp_evt_i(cmp_evt[ch]),
        .aq_a_i   (aq_a_cfg[ch]),
        .aq_b_i   (aq_b_cfg[ch]),
        .aq_a_o   (aq_a[ch]),
        .aq_b_o   (aq_b[ch])
    );

    pwm_deadband u_deadband (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .aq_a_i   (aq_a[ch]),
        .aq_b_i   (aq_b[ch]),
        .db_dual_i(db_dual[ch]),
        .db_inv_i (db_inv[ch]),
        .db_src_i (db_src[ch]),
        .red_i    (red[ch]),
        .fed_i    (fed[ch]),
        .db_hi_o  (db_hi[ch]),
        .db_lo_o  (db_lo[ch])
    );

    // Output select: disabled outputs are off, a trip applies each side's
    // action, otherwise the dead band drives the requests.
    assign req_hi[ch] = !oe ? 1'b0 : trip ? trip_request(tz_hi[ch], hi_q[ch]) : db_hi[ch];
    assign req_lo[ch] = !oe ? 1'b0 : trip ? trip_request(tz_lo[ch], lo_q[ch]) : db_lo[ch];

    pwm_interlock #(
        .MIN_DEAD(CFG.min_dead)
    ) u_interlock (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .req_hi_i  (req_hi[ch]),
        .req_lo_i  (req_lo[ch]),
        .hi_o      (hi_q[ch]),
        .lo_o      (lo_q[ch]),
        .suppress_o(suppress[ch])
    );

    assign out_state[ch] = '{
            lo: lo_q[ch],
            hi: hi_q[ch],
            db_lo: db_lo[ch],
            db_hi: db_hi[ch],
            aq_b: aq_b[ch],
            aq_a: aq_a[ch]
        };
  end

  // Asynchronous trip gate, after the output registers: a deliberate
  // combinational path from the trip pins to the outputs that needs no
  // clock and can only turn outputs off (an AND with the inverted trip).
  assign async_trip = |(trip_i & async_en);
  assign pwm_hi_o   = hi_q & ~{NUM_CH{async_trip}};
  assign pwm_lo_o   = lo_q & ~{NUM_CH{async_trip}};

`ifndef SYNTHESIS
  // verilog_format: off
  // Never both sides of a pair on at the pins, in any cycle out of the
  // pin reset; inside it every output is off (checked from the reset's
  // second edge: a simulator that sees no reset edge clears the random
  // initial state only at the first one).
  a_pins_never_both_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pwm_hi_o & pwm_lo_o) == '0)
  else $error("pwm: high and low side on together at the pins");

  a_off_in_reset :
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> (pwm_hi_o | pwm_lo_o) == '0)
  else $error("pwm: an output on during reset");

  // While the synchronized reset is still held after the pin's release,
  // every output stays off.
  a_off_in_sync_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rst_n |-> (pwm_hi_o | pwm_lo_o) == '0)
  else $error("pwm: an output on while the internal reset is held");

  // A trip with the off action turns the side's register off at the next edge.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_trip_check
    a_trip_turns_hi_off :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      trip && tz_hi[ch] != pwm_pkg::TZ_ON && tz_hi[ch] != pwm_pkg::TZ_HOLD |=> !hi_q[ch])
    else $error("pwm: trip did not turn the high side off");

    a_trip_turns_lo_off :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      trip && tz_lo[ch] != pwm_pkg::TZ_ON && tz_lo[ch] != pwm_pkg::TZ_HOLD |=> !lo_q[ch])
    else $error("pwm: trip did not turn the low side off");
  end
  // verilog_format: on
`endif

endmodule
