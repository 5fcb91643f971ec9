// Proof harness of the whole brake block: free bus requests (so any
// register contents), free command, feedback and heartbeat pins and resets
// in every cycle. Each property is one boolean expression over the present
// state and registered copies of the cycle before.
`ifdef BRAKE_FORMAL_CFG_SMALL
`define BRAKE_FORMAL_CFG brake_formal_pkg::CFG_SMALL
`else
`define BRAKE_FORMAL_CFG brake_pkg::BRAKE_CFG_DEFAULT
`endif

module brake_formal #(
    parameter brake_pkg::brake_cfg_t CFG = `BRAKE_FORMAL_CFG
) (
    input logic              clk_i,
    input logic              rst_ni,
    input cmn_pkg::reg_req_t reg_req_i,
    input logic              cmd_a_i,
    input logic              cmd_b_i,
    input logic              hb_i,
    input logic              fb_a_i,
    input logic              fb_b_i
);

  localparam int unsigned CH_A = brake_pkg::CH_A;
  localparam int unsigned CH_B = brake_pkg::CH_B;
  // Pin samples at engage after which both switches must be off.
  localparam int unsigned ENGAGE_SAMPLES = CFG.cmd_filt + 3;
  localparam int unsigned ENGAGE_CNT_W = 5;

  cmn_pkg::reg_rsp_t reg_rsp;
  logic              sw_a;
  logic              sw_b;
  logic              fault;
  logic              irq;

  brake #(
      .CFG(CFG)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp),
      .cmd_a_i  (cmd_a_i),
      .cmd_b_i  (cmd_b_i),
      .hb_i     (hb_i),
      .fb_a_i   (fb_a_i),
      .fb_b_i   (fb_b_i),
      .sw_a_o   (sw_a),
      .sw_b_o   (sw_b),
      .fault_o  (fault),
      .irq_o    (irq)
  );

  // Internal signals the properties speak about.
  logic [1:0] sw;
  logic [1:0] release_ch;
  logic [1:0] engage_ch;
  logic [1:0] latch;
  logic       det_any;
  logic       clear;
  logic       running;

  assign sw         = u_dut.sw;
  assign release_ch = u_dut.release_ch;
  assign engage_ch  = u_dut.engage_ch;
  assign latch      = u_dut.latch;
  assign det_any    = |u_dut.det;
  assign clear      = u_dut.clear;
  assign running    = u_dut.rst_sync_n;

  // Formal-only first-cycle marker: the proof starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      m_start_in_reset : assume (!rst_ni);
    end
  end

  // Registered copies of the cycle before, and ghost state.
  logic [             1:0] ok_q;
  logic [             1:0] latch_q;
  logic [             1:0] clear_ok_q;
  logic                    det_q;
  logic                    past_valid_q = 1'b0;
  logic [             1:0] no_engage_q = 2'b11;
  logic [ENGAGE_CNT_W-1:0] engage_cnt_a_q = '0;
  logic [ENGAGE_CNT_W-1:0] engage_cnt_b_q = '0;
  logic [             1:0] no_engage_d;

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      // Set while latched and not cleared; kept while the view shows release.
      no_engage_d[ch] = !running || (latch[ch] && !(clear && engage_ch[ch])) ||
          (no_engage_q[ch] && release_ch[ch]);
    end
  end

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    for (int ch = 0; ch < 2; ch++) begin
      ok_q[ch] <= release_ch[ch] && !latch[ch] && !det_any;
      clear_ok_q[ch] <= clear && engage_ch[ch];
    end
    latch_q <= latch;
    det_q <= det_any;
    no_engage_q <= no_engage_d;
    engage_cnt_a_q <= cmd_a_i ? '0 : (&engage_cnt_a_q ? engage_cnt_a_q : engage_cnt_a_q + 1'b1);
    engage_cnt_b_q <= cmd_b_i ? '0 : (&engage_cnt_b_q ? engage_cnt_b_q : engage_cnt_b_q + 1'b1);
  end

  logic engage_pin;
  assign engage_pin = (engage_cnt_a_q >= ENGAGE_CNT_W'(ENGAGE_SAMPLES)) ||
      (engage_cnt_b_q >= ENGAGE_CNT_W'(ENGAGE_SAMPLES));

  // Channel-local copies: the view and latch of the channel alone.
  logic ok_a_local_q;
  logic ok_b_local_q;
  always_ff @(posedge clk_i) begin
    ok_a_local_q <= release_ch[CH_A] && !latch[CH_A];
    ok_b_local_q <= release_ch[CH_B] && !latch[CH_B];
  end

`ifdef BRAKE_FORMAL_SAFETY
  // Each switch on only after a cycle with its own view at release and no
  // fault latched or detected; a command at engage turns both off.
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      a_sw_a_own_release : assert (!sw[CH_A] || ok_q[CH_A]);
      a_sw_b_own_release : assert (!sw[CH_B] || ok_q[CH_B]);
      a_engage_pin_off : assert (!engage_pin || (!sw_a && !sw_b));
    end
  end
`endif

`ifdef BRAKE_FORMAL_FAULT
  // A detection turns both switches off in the next cycle; a latch keeps
  // its own switch off.
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      a_detection_off : assert (!det_q || (!sw_a && !sw_b));
      a_latch_a_off : assert (!latch_q[CH_A] || !sw_a);
      a_latch_b_off : assert (!latch_q[CH_B] || !sw_b);
    end
  end
`endif

`ifdef BRAKE_FORMAL_INTERLOCK
  // A latch falls only after an accepted clear with its view at engage; a
  // clear needs both views at engage; after a fault a switch stays off
  // until its view has left release in or after the clear cycle.
  always_ff @(posedge clk_i) begin
    if (past_valid_q && running) begin
      a_latch_a_falls_on_clear : assert (!(latch_q[CH_A] && !latch[CH_A]) || clear_ok_q[CH_A]);
      a_latch_b_falls_on_clear : assert (!(latch_q[CH_B] && !latch[CH_B]) || clear_ok_q[CH_B]);
      a_clear_needs_engage : assert (!clear || (&engage_ch));
      // The ghost implies the latch: a clear needs engage, so it ends both.
      a_ghost_latched_a : assert (!no_engage_q[CH_A] || latch[CH_A]);
      a_ghost_latched_b : assert (!no_engage_q[CH_B] || latch[CH_B]);
      a_restart_a : assert (!(no_engage_q[CH_A] && sw[CH_A]));
      a_restart_b : assert (!(no_engage_q[CH_B] && sw[CH_B]));
    end
  end
`endif

`ifdef BRAKE_FORMAL_UPSET_A
  // Every flop of channel A and every shared flop is free (see the .sby
  // script): channel B's switch still follows only its own view.
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      a_sw_b_own_release : assert (!sw[CH_B] || ok_b_local_q);
      a_engage_pin_b_off : assert (!engage_pin || !sw_b);
    end
  end
`endif

`ifdef BRAKE_FORMAL_UPSET_B
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      a_sw_a_own_release : assert (!sw[CH_A] || ok_a_local_q);
      a_engage_pin_a_off : assert (!engage_pin || !sw_a);
    end
  end
`endif

`ifdef BRAKE_FORMAL_COVER
  logic clear_seen_q = 1'b0;
  always_ff @(posedge clk_i) begin
    if (clear && running) begin
      clear_seen_q <= 1'b1;
    end
  end
  // A fault after a release: the test pulse of A finds its feedback high.

  always_ff @(posedge clk_i) begin
    if (running) begin
      c_release : cover (sw_a && sw_b);
      c_hold_chop : cover (u_dut.chop[CH_B] && u_dut.stable[CH_B] && !sw_b && sw_a);
      c_test_pulse_a : cover (u_dut.tp_pulse[CH_A] && u_dut.state[CH_A] == brake_pkg::SEQ_HOLD);
      c_test_pulse_b : cover (u_dut.tp_pulse[CH_B]);
      c_test_pulse_fault : cover (clear_seen_q && u_dut.det.tp_a);
      c_clear : cover (clear && latch[CH_A]);
    end
  end
`endif

endmodule
