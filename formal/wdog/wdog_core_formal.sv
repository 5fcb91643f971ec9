// Proof harness of the watchdog-domain core: every input from the crossings
// (command valid and word, done toggle, snapshot take) is free in every
// cycle, and the reset may assert at any time; the violations and the pulse
// are restated from the specification. With WDOG_FORMAL_COVER a small CFG
// keeps the cover traces short.
`ifdef WDOG_FORMAL_COVER
`define WDOG_FORMAL_CFG '{reload_reset: 24'd5, window_reset: 24'd5, warn_reset: 24'd0, \
                          resp_len_reset: 16'd3, resp_len_min: 16'd2, clkmon_reset: 16'd256, \
                          bclk_timeout: 8'd8}
`else
`define WDOG_FORMAL_CFG wdog_pkg::WDOG_CFG_DEFAULT
`endif

module wdog_core_formal #(
    parameter wdog_pkg::wdog_cfg_t CFG = `WDOG_FORMAL_CFG
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           cmd_valid_i,
    input wdog_pkg::cmd_t cmd_i,
    input logic           cmd_done_i,
    input logic           take_i
);

  wdog_pkg::snap_t snap;
  logic rst_req;

  wdog_core #(
      .CFG(CFG)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_i      (cmd_i),
      .cmd_done_i (cmd_done_i),
      .take_i     (take_i),
      .snap_o     (snap),
      .rst_req_o  (rst_req)
  );

  // Formal-only first-cycle marker: the proof starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The specification's events, formed here from the core's registers and
  // the free inputs (Architecture, the core), not from the core's own
  // decision logic: enable pair, counter pair, key state, window, bus-clock
  // count.
  localparam wdog_pkg::bclk_t BCLK_T = CFG.bclk_timeout;
  logic s_en;
  logic s_key;
  logic s_k1;
  logic s_k2;
  logic s_expire;
  logic s_early;
  logic s_badkey;
  logic s_cmp;
  logic s_bclk;
  logic s_viol;
  wdog_pkg::cause_t s_cause;
  assign s_en = u_dut.en_q || !u_dut.en_n_q;
  assign s_key = s_en && cmd_valid_i && (cmd_i.op == wdog_pkg::OP_KEY);
  assign s_k1 = (cmd_i.data[wdog_pkg::KEY_W-1:0] == wdog_pkg::SERVICE_KEY1);
  assign s_k2 = (cmd_i.data[wdog_pkg::KEY_W-1:0] == wdog_pkg::SERVICE_KEY2);
  assign s_expire = s_en && (u_dut.u_counter.cnt_q == '0);
  assign s_early = s_key && s_k2 && u_dut.u_key.first_q && (u_dut.u_counter.cnt_q > u_dut.window_q);
  assign s_badkey = s_key && !(s_k1 && !u_dut.u_key.first_q) && !(s_k2 && u_dut.u_key.first_q);
  assign s_cmp = (s_en && (u_dut.u_counter.cnt_q != ~u_dut.u_counter.cnt_inv_q)) ||
      (u_dut.en_q == u_dut.en_n_q);
  assign s_bclk = s_en && (BCLK_T != '0) && !take_i && (u_dut.bclk_cnt_q == BCLK_T - 8'd1);
  assign s_viol = s_expire || s_early || s_badkey || s_cmp || s_bclk;
  assign s_cause = '{
          bclk: s_bclk,
          cmp: s_cmp,
          badkey: s_badkey,
          early: s_early,
          expire: s_expire
      };

  // The response the specification asks for, as a harness model: high in
  // the L = RESP cycles after the last violation, L taken at the violation.
  logic h_req_q;
  wdog_pkg::resp_t h_left_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_req_q  <= 1'b0;
      h_left_q <= '0;
    end else if (s_viol) begin
      h_req_q  <= 1'b1;
      h_left_q <= u_dut.resp_len_q - 16'd1;
    end else if (h_left_q != '0) begin
      h_req_q  <= 1'b1;
      h_left_q <= h_left_q - 16'd1;
    end else begin
      h_req_q <= 1'b0;
    end
  end

  // Registered copies of the previous cycle (no reset: they follow the
  // design in every cycle, reset cycles included).
  logic prev_run_q;
  logic prev_viol_q;
  logic prev_req_q;
  logic prev_en_err_q;
  wdog_pkg::cause_t prev_cause_q;
  always_ff @(posedge clk_i) begin
    prev_run_q    <= rst_ni;
    prev_viol_q   <= s_viol;
    prev_req_q    <= rst_req;
    prev_en_err_q <= (u_dut.en_q == u_dut.en_n_q);
    prev_cause_q  <= s_cause;
  end

  logic step_on;
  assign step_on = !init_q && prev_run_q && rst_ni;

  always_comb begin
    if (init_q) begin
      m_start_in_reset : assume (!rst_ni);
    end
`ifndef WDOG_FORMAL_COVER
    // Without an upset the two counter copies never differ, nor the two
    // enable copies.
    a_copies_agree : assert (u_dut.u_counter.cnt_q == ~u_dut.u_counter.cnt_inv_q);
    a_enable_copies_agree : assert (u_dut.en_q != u_dut.en_n_q);
    // A violation in cycle t raises the reset request in t + 1.
    a_violation_response : assert (!step_on || !prev_viol_q || rst_req);
    // Exactly the specified pulse: high in the L cycles after the last
    // violation and at no other time (both bounds of its length).
    a_request_is_the_pulse : assert (rst_req == h_req_q);
    a_request_left : assert (u_dut.rem_q == h_left_q);
    // Every cause of a violation is recorded in the next cycle.
    a_cause_recorded : assert (!step_on || ((snap.cause & prev_cause_q) == prev_cause_q));
    // The request is off in reset; its length never goes below the floor.
    a_no_request_in_reset : assert (rst_ni || !rst_req);
    a_resp_floor : assert (u_dut.resp_len_q >= CFG.resp_len_min);
`endif
  end

`ifdef WDOG_FORMAL_COVER
`ifdef WDOG_FORMAL_COVER_ENABLE
  // The enable copies cut apart (the inverted copy free, standing for an
  // upset): their disagreement is a compare violation and the request follows.
  c_enable_compare :
  cover property (@(posedge clk_i) rst_ni && prev_run_q && prev_en_err_q && rst_req &&
                  snap.cause.cmp);
`else
  // From reset, through the command inputs alone (the inverted counter copy
  // is cut free in this run, standing for an upset).
  c_service_accepted :
  cover property (@(posedge clk_i) rst_ni && u_dut.service);
  c_expiry :
  cover property (@(posedge clk_i) rst_ni && u_dut.expire);
  c_early_service :
  cover property (@(posedge clk_i) rst_ni && u_dut.early);
  c_bad_key :
  cover property (@(posedge clk_i) rst_ni && u_dut.badkey);
  c_counter_compare :
  cover property (@(posedge clk_i) rst_ni && u_dut.cmp_err);
  c_bus_clock_lost :
  cover property (@(posedge clk_i) rst_ni && u_dut.bclk_err);
  c_cause_cleared :
  cover property (@(posedge clk_i) rst_ni && prev_run_q && u_dut.cause_clear && snap.cause != '0);
  c_pulse_complete :
  cover property (@(posedge clk_i) rst_ni && prev_run_q && prev_req_q && !rst_req);
  c_early_warning :
  cover property (@(posedge clk_i) rst_ni && u_dut.warn_evt);
`endif
`endif

endmodule
