// Dual-channel holding-brake driver: high side (channel A) and low side
// (channel B) in series with the coil, each channel with its own view of
// both commands, sequencer, readback and test pulses; a shared fault
// controller that can only turn switches off; registers on the common bus.
module brake #(
    parameter brake_pkg::brake_cfg_t CFG = brake_pkg::BRAKE_CFG_DEFAULT,
    parameter type reg_req_t = cmn_pkg::reg_req_t,
    parameter type reg_rsp_t = cmn_pkg::reg_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    input  logic     cmd_a_i,
    input  logic     cmd_b_i,
    input  logic     hb_i,
    input  logic     fb_a_i,
    input  logic     fb_b_i,
    output logic     sw_a_o,
    output logic     sw_b_o,
    output logic     fault_o,
    output logic     irq_o
);

  localparam int unsigned NUM_CH = brake_pkg::NUM_CH;
  localparam int unsigned CH_A = brake_pkg::CH_A;
  localparam int unsigned CH_B = brake_pkg::CH_B;

  logic rst_sync_n;

  cmn_rst_sync #(
      .STAGES(brake_pkg::SYNC_STAGES)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // -------------------------------------------------------------------------
  // Per-channel signals, index CH_A or CH_B
  // -------------------------------------------------------------------------
  brake_pkg::timing_t    [NUM_CH-1:0]             timing;
  logic                  [NUM_CH-1:0]             cmd_pins;
  logic                  [NUM_CH-1:0]             fb_pins;
  logic                  [NUM_CH-1:0][NUM_CH-1:0] view;
  logic                  [NUM_CH-1:0]             release_ch;
  logic                  [NUM_CH-1:0]             engage_ch;
  logic                  [NUM_CH-1:0]             disc_fault;
  logic                  [NUM_CH-1:0]             kill;
  logic                  [NUM_CH-1:0]             latch;
  logic                  [NUM_CH-1:0]             tp_pulse;
  logic                  [NUM_CH-1:0]             tp_fault;
  logic                  [NUM_CH-1:0]             sw;
  logic                  [NUM_CH-1:0]             chop;
  logic                  [NUM_CH-1:0]             stable;
  logic                  [NUM_CH-1:0]             run;
  brake_pkg::seq_state_e [NUM_CH-1:0]             state;
  logic                  [NUM_CH-1:0]             fb_filt;
  logic                  [NUM_CH-1:0]             rb_fault;

  assign cmd_pins[CH_A] = cmd_a_i;
  assign cmd_pins[CH_B] = cmd_b_i;
  assign fb_pins[CH_A]  = fb_a_i;
  assign fb_pins[CH_B]  = fb_b_i;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    // This channel's own view of both commands.
    brake_cmd_in #(
        .CFG(CFG)
    ) u_cmd_in (
        .clk_i       (clk_i),
        .rst_ni      (rst_sync_n),
        .cmd_i       (cmd_pins),
        .disc_time_i (timing[ch].disc),
        .cmd_o       (view[ch]),
        .release_o   (release_ch[ch]),
        .engage_o    (engage_ch[ch]),
        .disc_fault_o(disc_fault[ch])
    );

    // Only the low side chops in the hold.
    brake_seq #(
        .CHOP(ch == CH_B)
    ) u_seq (
        .clk_i      (clk_i),
        .rst_ni     (rst_sync_n),
        .release_i  (release_ch[ch]),
        .kill_i     (kill[ch]),
        .tp_i       (tp_pulse[ch]),
        .pullin_i   (timing[ch].pullin),
        .hold_step_i(timing[ch].hold_step),
        .hold_duty_i(timing[ch].hold_duty),
        .sw_o       (sw[ch]),
        .chop_o     (chop[ch]),
        .stable_o   (stable[ch]),
        .run_o      (run[ch]),
        .state_o    (state[ch])
    );

    brake_readback #(
        .CFG(CFG)
    ) u_readback (
        .clk_i   (clk_i),
        .rst_ni  (rst_sync_n),
        .fb_i    (fb_pins[ch]),
        .sw_i    (sw[ch]),
        .chop_i  (chop[ch]),
        .stable_i(stable[ch]),
        .settle_i(timing[ch].settle),
        .fb_o    (fb_filt[ch]),
        .fault_o (rb_fault[ch])
    );

    brake_tpulse #(
        .SLOT(ch == CH_B)
    ) u_tpulse (
        .clk_i   (clk_i),
        .rst_ni  (rst_sync_n),
        .run_i   (run[ch]),
        .fb_i    (fb_filt[ch]),
        .period_i(timing[ch].tp_period),
        .width_i (timing[ch].tp_width),
        .pulse_o (tp_pulse[ch]),
        .fault_o (tp_fault[ch])
    );
  end

  // -------------------------------------------------------------------------
  // Shared units: each can only turn switches off
  // -------------------------------------------------------------------------
  logic                                       hb_sync;
  logic                                       hb_fault;
  brake_pkg::time_t                           hb_timeout;
  logic                                       cfg_mismatch;
  logic                                       clear;
  brake_pkg::cause_t                          det_units;
  brake_pkg::cause_t                          det;
  brake_pkg::cause_t                          cause;
  logic              [brake_pkg::STATE_W-1:0] state_word;

  brake_heartbeat u_heartbeat (
      .clk_i    (clk_i),
      .rst_ni   (rst_sync_n),
      .hb_i     (hb_i),
      .timeout_i(hb_timeout),
      .hb_o     (hb_sync),
      .fault_o  (hb_fault)
  );

  always_comb begin
    det_units        = '0;
    det_units.disc_a = disc_fault[CH_A];
    det_units.disc_b = disc_fault[CH_B];
    det_units.rb_a   = rb_fault[CH_A];
    det_units.rb_b   = rb_fault[CH_B];
    det_units.tp_a   = tp_fault[CH_A];
    det_units.tp_b   = tp_fault[CH_B];
    det_units.hb     = hb_fault;
    det_units.cfg    = cfg_mismatch;
  end

  brake_fault u_fault (
      .clk_i   (clk_i),
      .rst_ni  (rst_sync_n),
      .det_i   (det_units),
      .clear_i (clear),
      .engage_i(engage_ch),
      .kill_o  (kill),
      .latch_o (latch),
      .det_o   (det),
      .cause_o (cause)
  );

  // STATE register; bit 15 (LOCK) is filled in by the register block.
  assign state_word = {
    1'b0,
    hb_sync,
    fb_filt[CH_B],
    fb_filt[CH_A],
    view[CH_B],
    view[CH_A],
    latch[CH_B],
    latch[CH_A],
    sw[CH_B],
    sw[CH_A],
    state[CH_B],
    state[CH_A]
  };

  brake_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .req_i         (reg_req_i),
      .rsp_o         (reg_rsp_o),
      .engage_i      (engage_ch),
      .det_i         (det),
      .cause_i       (cause),
      .state_i       (state_word),
      .timing_a_o    (timing[CH_A]),
      .timing_b_o    (timing[CH_B]),
      .hb_timeout_o  (hb_timeout),
      .cfg_mismatch_o(cfg_mismatch),
      .clear_o       (clear),
      .irq_o         (irq_o)
  );

  assign sw_a_o  = sw[CH_A];
  assign sw_b_o  = sw[CH_B];
  assign fault_o = latch[CH_A] || latch[CH_B];

`ifndef SYNTHESIS
  // Pin samples of each command before the switches must be off: the
  // synchronizer, the filter and the switch register (Architecture).
  localparam int unsigned ENGAGE_SAMPLES = CFG.cmd_filt + 3;

  // verilog_format: off
  // The safety property: a switch is on only if its own channel's view
  // showed both commands at release, with no fault latched or detected,
  // in the cycle before.
  a_sw_a_needs_own_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 sw_a_o |-> $past(release_ch[CH_A] && !latch[CH_A] && !(|det)))
  else $error("brake: high side on without its view's release or with a fault");

  a_sw_b_needs_own_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 sw_b_o |-> $past(release_ch[CH_B] && !latch[CH_B] && !(|det)))
  else $error("brake: low side on without its view's release or with a fault");

  // At the pins: a command at engage for ENGAGE_SAMPLES edges turns both off.
  a_engage_a_turns_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!cmd_a_i) [* ENGAGE_SAMPLES] |=> !sw_a_o && !sw_b_o)
  else $error("brake: switches on while command A asks for engage");

  a_engage_b_turns_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!cmd_b_i) [* ENGAGE_SAMPLES] |=> !sw_a_o && !sw_b_o)
  else $error("brake: switches on while command B asks for engage");

  // Any detection turns both switches off in the next cycle.
  a_fault_turns_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|det) |=> !sw_a_o && !sw_b_o)
  else $error("brake: a switch still on the cycle after a detection");

  a_latch_a_keeps_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch[CH_A] |=> !sw_a_o)
  else $error("brake: high side on the cycle after its latch was set");

  a_latch_b_keeps_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latch[CH_B] |=> !sw_b_o)
  else $error("brake: low side on the cycle after its latch was set");
  // verilog_format: on

  // Restart interlock: set in reset and while a latch is set and not being
  // cleared, kept while the channel's view shows release; while it is set
  // the channel's switch stays off (a clear needs engage, so a switch turns
  // on only after its view has left release in or after the clear cycle).
  logic [NUM_CH-1:0] no_engage_q;
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_interlock_check
    always_ff @(posedge clk_i or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        no_engage_q[ch] <= 1'b1;
      end else begin
        no_engage_q[ch] <= (latch[ch] && !(clear && engage_ch[ch])) ||
            (no_engage_q[ch] && release_ch[ch]);
      end
    end

    // verilog_format: off
    a_restart_interlock :
    assert property (@(posedge clk_i) disable iff (!rst_sync_n) !(no_engage_q[ch] && sw[ch]))
    else $error("brake: a switch on after a fault before its view left release");
    // verilog_format: on
  end
  // verilog_format: off

  // Switches are off during reset, checked from a reset's second edge on:
  // a reset already low at time 0 gives a simulator no reset edge, so the
  // flops hold their random initial values until the first clock edge.
  a_off_in_reset :
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> !sw_a_o && !sw_b_o)
  else $error("brake: a switch on during reset");
  // verilog_format: on
`endif

endmodule
