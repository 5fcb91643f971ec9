// Watchdog-domain core: configuration in force, enable and lock, the counter
// pair and its load rule, key sequence and window, early warning, bus-clock
// monitor, violation, reset-request pulse, reset cause and the snapshot data.
module wdog_core #(
    parameter wdog_pkg::wdog_cfg_t CFG = wdog_pkg::WDOG_CFG_DEFAULT
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            cmd_valid_i,
    input  wdog_pkg::cmd_t  cmd_i,
    input  logic            cmd_done_i,
    input  logic            take_i,
    output wdog_pkg::snap_t snap_o,
    output logic            rst_req_o
);

  localparam wdog_pkg::bclk_t BCLK_LIMIT = CFG.bclk_timeout;
  localparam logic BCLK_ON = (CFG.bclk_timeout != '0);
  localparam wdog_pkg::bclk_t BCLK_ONE = wdog_pkg::bclk_t'(1);
  localparam wdog_pkg::resp_t RESP_ONE = wdog_pkg::resp_t'(1);

  // -------------------------------------------------------------------------
  // Configuration in force: written by commands only while disabled
  // -------------------------------------------------------------------------
  logic en_q;
  logic en_n_q;
  logic enabled;
  logic en_err;
  wdog_pkg::cnt_t reload_q;
  wdog_pkg::cnt_t window_q;
  wdog_pkg::cnt_t warn_q;
  wdog_pkg::resp_t resp_len_q;
  logic cfg_write;
  logic we_ctrl;
  logic we_reload;
  logic we_window;
  logic we_warn;
  logic we_resp;

  // The enable is held twice, the second copy inverted. Either copy enables
  // (an upset can only turn the watchdog on); copies that disagree are a
  // compare violation, and both are then set to enabled.
  assign enabled = en_q || !en_n_q;
  assign en_err  = (en_q == en_n_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q   <= 1'b0;
      en_n_q <= 1'b1;
    end else if (en_err || (we_ctrl && cmd_i.data[wdog_pkg::CTRL_EN])) begin
      en_q   <= 1'b1;
      en_n_q <= 1'b0;
    end
  end

  // Keys, cause clears and the unused op change no configuration.
  assign cfg_write = cmd_valid_i && !enabled;
  assign we_ctrl   = cfg_write && (cmd_i.op == wdog_pkg::OP_CTRL);
  assign we_reload = cfg_write && (cmd_i.op == wdog_pkg::OP_RELOAD);
  assign we_window = cfg_write && (cmd_i.op == wdog_pkg::OP_WINDOW);
  assign we_warn   = cfg_write && (cmd_i.op == wdog_pkg::OP_WARN);
  assign we_resp   = cfg_write && (cmd_i.op == wdog_pkg::OP_RESP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q   <= CFG.reload_reset;
      window_q   <= CFG.window_reset;
      warn_q     <= CFG.warn_reset;
      resp_len_q <= CFG.resp_len_reset;
    end else begin
      if (we_reload) begin
        reload_q <= cmd_i.data;
      end
      if (we_window) begin
        window_q <= cmd_i.data;
      end
      if (we_warn) begin
        warn_q <= cmd_i.data;
      end
      if (we_resp) begin
        resp_len_q <= wdog_pkg::clamp_resp(cmd_i.data[wdog_pkg::RESP_W-1:0], CFG.resp_len_min);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Counter pair, keys and window
  // -------------------------------------------------------------------------
  wdog_pkg::cnt_t cnt;
  logic mismatch;
  logic load;
  logic key_valid;
  logic service;
  logic early;
  logic badkey;
  logic key_first;
  logic expire;
  logic cmp_err;
  logic bclk_err;
  logic viol;
  logic warn_evt;
  logic rst_req_q;

  assign key_valid = cmd_valid_i && (cmd_i.op == wdog_pkg::OP_KEY);

  wdog_key u_key (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (enabled),
      .key_valid_i(key_valid),
      .key_i      (cmd_i.data[wdog_pkg::KEY_W-1:0]),
      .cnt_i      (cnt),
      .window_i   (window_q),
      .clear_i    (viol),
      .service_o  (service),
      .early_o    (early),
      .badkey_o   (badkey),
      .first_o    (key_first)
  );

  // Reload while disabled, on a violation or a valid service, and while the
  // reset request is held, so counting restarts from R after the pulse.
  assign load = !enabled || viol || service || rst_req_q;

  wdog_counter #(
      .RESET_VALUE(CFG.reload_reset)
  ) u_counter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (load),
      .reload_i  (reload_q),
      .cnt_o     (cnt),
      .mismatch_o(mismatch)
  );

  // -------------------------------------------------------------------------
  // Bus-clock monitor: the snapshot acknowledge comes from a bus-domain flop
  // that only the power-on reset clears, so it stops only with the bus clock.
  // -------------------------------------------------------------------------
  wdog_pkg::bclk_t bclk_cnt_q;
  logic bclk_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bclk_cnt_q <= '0;
    end else if (take_i || !BCLK_ON) begin
      bclk_cnt_q <= '0;
    end else if (bclk_cnt_q != BCLK_LIMIT) begin
      bclk_cnt_q <= bclk_cnt_q + BCLK_ONE;
    end
  end

  assign bclk_lost = BCLK_ON && (bclk_cnt_q == BCLK_LIMIT);

  // -------------------------------------------------------------------------
  // Violations and the response
  // -------------------------------------------------------------------------
  assign expire = enabled && (cnt == '0);
  assign cmp_err = (enabled && mismatch) || en_err;
  assign bclk_err = enabled && BCLK_ON && !take_i && (bclk_cnt_q == BCLK_LIMIT - BCLK_ONE);
  assign viol = expire || early || badkey || cmp_err || bclk_err;
  assign warn_evt = enabled && !rst_req_q && (warn_q != '0) && (cnt == warn_q);

  wdog_pkg::resp_t rem_q;

  // High in the L cycles after a violation; a violation during the pulse
  // restarts it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_req_q <= 1'b0;
      rem_q     <= '0;
    end else if (viol) begin
      rst_req_q <= 1'b1;
      rem_q     <= resp_len_q - RESP_ONE;
    end else if (rem_q != '0) begin
      rst_req_q <= 1'b1;
      rem_q     <= rem_q - RESP_ONE;
    end else begin
      rst_req_q <= 1'b0;
    end
  end

  assign rst_req_o = rst_req_q;

  // Reset cause: sticky, cleared only by the keyed command; a violation in
  // the cycle of a clear still sets its bit.
  wdog_pkg::cause_t cause_q;
  wdog_pkg::cause_t cause_set;
  logic cause_clear;

  assign cause_set = '{
          bclk: bclk_err,
          cmp: cmp_err,
          badkey: badkey,
          early: early,
          expire: expire
      };
  assign cause_clear = cmd_valid_i && (cmd_i.op == wdog_pkg::OP_CAUSE_CLR) &&
      (cmd_i.data[wdog_pkg::KEY_W-1:0] == wdog_pkg::CAUSE_CLEAR_KEY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '0;
    end else if (cause_clear) begin
      cause_q <= cause_set;
    end else begin
      cause_q <= cause_q | cause_set;
    end
  end

  // Events not yet in a snapshot: each lands in exactly one.
  logic warn_pend_q;
  logic viol_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warn_pend_q <= 1'b0;
      viol_pend_q <= 1'b0;
    end else if (take_i) begin
      warn_pend_q <= 1'b0;
      viol_pend_q <= 1'b0;
    end else begin
      warn_pend_q <= warn_pend_q || warn_evt;
      viol_pend_q <= viol_pend_q || viol;
    end
  end

  assign snap_o = '{
          cmd_done: cmd_done_i,
          viol_evt: viol_pend_q || viol,
          warn_evt: warn_pend_q || warn_evt,
          bclk_lost: bclk_lost,
          rst_req: rst_req_q,
          key_first: key_first,
          cause: cause_q,
          en: enabled,
          resp_len: resp_len_q,
          warn: warn_q,
          window: window_q,
          reload: reload_q,
          cnt: cnt
      };

`ifndef SYNTHESIS
  initial begin
    a_cfg_resp :
    assert (CFG.resp_len_min >= 1 && CFG.resp_len_reset >= CFG.resp_len_min)
    else $fatal(1, "wdog_core: CFG needs resp_len_min >= 1 and resp_len_reset >= resp_len_min");
    a_cfg_bclk :
    assert (CFG.bclk_timeout == 0 || CFG.bclk_timeout >= 8)
    else $fatal(1, "wdog_core: CFG.bclk_timeout must be 0 or at least 8");
  end

  // verilog_format: off
  // A violation raises the reset request at the next edge (within 2 clocks).
  a_violation_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) viol |=> rst_req_q)
  else $error("wdog_core: a violation without the reset request");

  // The request stays high for RESP clocks and falls only when they are done.
  a_request_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_req_q && rem_q != '0 |=> rst_req_q)
  else $error("wdog_core: the reset request fell early");

  a_request_needs_violation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(rst_req_q) |-> $past(viol))
  else $error("wdog_core: a reset request without a violation");

  // Every cause of a violation is recorded in the next cycle.
  a_cause_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    viol |=> (cause_q & $past(cause_set)) == $past(cause_set))
  else $error("wdog_core: a violation's cause was not recorded");

  // Without an upset the enable copies are complementary.
`ifndef WDOG_UPSET
  a_enable_copies_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !en_err)
  else $error("wdog_core: the enable copies differ");
`endif

  a_enable_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enabled |=> enabled)
  else $error("wdog_core: the watchdog was disabled without a power-on reset");

  a_locked_config_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enabled |=> $stable(reload_q) && $stable(window_q) && $stable(warn_q) && $stable(resp_len_q))
  else $error("wdog_core: configuration changed while locked");

  a_resp_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_len_q >= CFG.resp_len_min)
  else $error("wdog_core: reset-request length below its floor");
  // verilog_format: on
`endif

endmodule
