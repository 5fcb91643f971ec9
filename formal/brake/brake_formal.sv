// Proof harness of the whole brake block: free bus requests (so any
// register contents), free command, feedback and heartbeat pins and resets
// in every cycle. Each property is one boolean expression over the present
// state and registered copies of the cycle before. flip_i (free) is read by
// the one-flip proof only.
`ifdef BRAKE_FORMAL_CFG_SMALL
`define BRAKE_FORMAL_CFG brake_formal_pkg::CFG_SMALL
`else
`define BRAKE_FORMAL_CFG brake_pkg::BRAKE_CFG_DEFAULT
`endif

module brake_formal #(
    parameter brake_pkg::brake_cfg_t CFG = `BRAKE_FORMAL_CFG
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input cmn_pkg::reg_req_t                                reg_req_i,
    input logic                                             cmd_a_i,
    input logic                                             cmd_b_i,
    input logic                                             hb_i,
    input logic                                             fb_a_i,
    input logic                                             fb_b_i,
    input logic              [brake_formal_pkg::FLIP_N-1:0] flip_i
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
  logic [             1:0] no_engage_q = 2'b00;
  logic [ENGAGE_CNT_W-1:0] engage_cnt_a_q = '0;
  logic [ENGAGE_CNT_W-1:0] engage_cnt_b_q = '0;
  logic [             1:0] no_engage_d;

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      // Set in reset and while latched and not cleared; kept while the view
      // shows release. It starts clear: the upset proofs may start from any
      // state of the block, and the first cycle's reset sets it otherwise.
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
  // Every flop of channel A and every shared flop is free, and so is the
  // accepted clear (see the .sby script): channel B's switch still follows
  // only its own view, and B's latch falls only with B's own view at
  // engage, so B's restart interlock holds whatever the register block does.
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      a_sw_b_own_release : assert (!sw[CH_B] || ok_b_local_q);
      a_engage_pin_b_off : assert (!engage_pin || !sw_b);
    end
    if (past_valid_q && running) begin
      a_latch_b_falls_on_clear : assert (!(latch_q[CH_B] && !latch[CH_B]) || clear_ok_q[CH_B]);
      a_restart_b : assert (!(no_engage_q[CH_B] && sw[CH_B]));
      a_ghost_latched_b : assert (!no_engage_q[CH_B] || latch[CH_B]);
    end
  end
`endif

`ifdef BRAKE_FORMAL_UPSET_B
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      a_sw_a_own_release : assert (!sw[CH_A] || ok_a_local_q);
      a_engage_pin_a_off : assert (!engage_pin || !sw_a);
    end
    if (past_valid_q && running) begin
      a_latch_a_falls_on_clear : assert (!(latch_q[CH_A] && !latch[CH_A]) || clear_ok_q[CH_A]);
      a_restart_a : assert (!(no_engage_q[CH_A] && sw[CH_A]));
      a_ghost_latched_a : assert (!no_engage_q[CH_A] || latch[CH_A]);
    end
  end
`endif

`ifdef BRAKE_FORMAL_ONEFLIP
  // One upset in the whole run: flip_i[k] lets register k of the list take
  // any value at one clock edge (a superset of a one-bit flip), and at most
  // one enable is ever set. The coil (both switches on) stays off while a
  // command pin asks for engage and in the cycle after a latch was set.
  localparam int unsigned FLIP_SW_A = brake_formal_pkg::FLIP_SW_A;
  localparam int unsigned FLIP_SW_B = brake_formal_pkg::FLIP_SW_B;

  for (genvar k = 0; k < brake_formal_pkg::FLIP_N; k++) begin : g_flip
    (* keep *) logic en;
    assign en = flip_i[k];
  end

  logic       flip_used_q = 1'b0;
  logic [1:0] sw_flip_q = 2'b00;
  always_ff @(posedge clk_i) begin
    flip_used_q <= flip_used_q || (|flip_i);
    sw_flip_q   <= {flip_i[FLIP_SW_B], flip_i[FLIP_SW_A]};
  end
  always_comb begin
    m_one_flip : assume (((flip_i & (flip_i - 1'b1)) == '0) && !(flip_used_q && (|flip_i)));
  end

  // The unused sequencer encoding (reachable here only by the upset) is
  // left for OFF at the next edge, never kept.
  logic [1:0] illegal_q = 2'b00;
  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < 2; ch++) begin
      illegal_q[ch] <= running && !(u_dut.state[ch] inside {brake_pkg::SEQ_OFF,
          brake_pkg::SEQ_PULLIN, brake_pkg::SEQ_HOLD});
    end
  end

  // The helpers strengthen the induction: a switch is on only after its own
  // view at release with no fault, unless its own register was the upset.
  always_ff @(posedge clk_i) begin
    if (past_valid_q) begin
      a_coil_engage : assert (!engage_pin || !(sw_a && sw_b));
      a_coil_latched : assert (!(latch_q[CH_A] || latch_q[CH_B]) || !(sw_a && sw_b));
      a_help_a : assert (!sw[CH_A] || ok_q[CH_A] || sw_flip_q[CH_A] || flip_i[FLIP_SW_A]);
      a_help_b : assert (!sw[CH_B] || ok_q[CH_B] || sw_flip_q[CH_B] || flip_i[FLIP_SW_B]);
      a_illegal_a_to_off : assert (!illegal_q[CH_A] || u_dut.state[CH_A] == brake_pkg::SEQ_OFF);
      a_illegal_b_to_off : assert (!illegal_q[CH_B] || u_dut.state[CH_B] == brake_pkg::SEQ_OFF);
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
