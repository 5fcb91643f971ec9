// Watchdog register block (bus domain): decodes the register bus, turns
// writes of watchdog-domain registers into commands, answers from the
// snapshot mirror, holds CLKMON, the watchdog-clock monitor, STATUS and irq.
module wdog_regs #(
    parameter wdog_pkg::wdog_cfg_t CFG = wdog_pkg::WDOG_CFG_DEFAULT,
    parameter type reg_req_t = cmn_pkg::reg_req_t,
    parameter type reg_rsp_t = cmn_pkg::reg_rsp_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  reg_req_t        req_i,
    output reg_rsp_t        rsp_o,
    output logic            irq_o,
    input  wdog_pkg::snap_t snap_i,
    input  logic            snap_new_i,
    input  logic            snap_valid_i,
    input  logic            cmd_busy_i,
    input  logic            sys_ok_i,
    output logic            cmd_wr_o,
    output wdog_pkg::cmd_t  cmd_o
);

  localparam int unsigned WORD_LSB = 2;  // byte address bits below a word
  localparam wdog_pkg::clkmon_t WCLK_ONE = wdog_pkg::clkmon_t'(1);
  localparam logic [7:0] ID_RESERVED = 8'h00;  // ID bits 15:8
  localparam cmn_pkg::bus_data_t ID_VALUE = {wdog_pkg::ID_TAG, ID_RESERVED, wdog_pkg::ID_VERSION};

  // -------------------------------------------------------------------------
  // Decode
  // -------------------------------------------------------------------------
  wdog_pkg::reg_addr_t word_addr;
  logic sel_id;
  logic sel_ctrl;
  logic sel_reload;
  logic sel_window;
  logic sel_warn;
  logic sel_resp;
  logic sel_clkmon;
  logic sel_key;
  logic sel_count;
  logic sel_cause;
  logic sel_state;
  logic sel_status;
  logic sel_irq_en;
  logic mapped;
  logic read_only;
  logic lockable;
  logic wdg_register;
  logic busy;
  logic locked;
  logic is_write;
  logic blocked;
  logic any_strobe;
  logic take_write;
  logic key_bad;
  logic cause_bad;
  logic bad_access;
  cmn_pkg::bus_data_t strobe_bits;
  cmn_pkg::bus_data_t ones_written;
  wdog_pkg::key_t key_merged;

  assign word_addr = {req_i.addr[cmn_pkg::BUS_ADDR_W-1:WORD_LSB], WORD_LSB'(0)};
  assign sel_id = (word_addr == wdog_pkg::REG_ID);
  assign sel_ctrl = (word_addr == wdog_pkg::REG_CTRL);
  assign sel_reload = (word_addr == wdog_pkg::REG_RELOAD);
  assign sel_window = (word_addr == wdog_pkg::REG_WINDOW);
  assign sel_warn = (word_addr == wdog_pkg::REG_WARN);
  assign sel_resp = (word_addr == wdog_pkg::REG_RESP);
  assign sel_clkmon = (word_addr == wdog_pkg::REG_CLKMON);
  assign sel_key = (word_addr == wdog_pkg::REG_KEY);
  assign sel_count = (word_addr == wdog_pkg::REG_COUNT);
  assign sel_cause = (word_addr == wdog_pkg::REG_CAUSE);
  assign sel_state = (word_addr == wdog_pkg::REG_STATE);
  assign sel_status = (word_addr == wdog_pkg::REG_STATUS);
  assign sel_irq_en = (word_addr == wdog_pkg::REG_IRQ_EN);

  assign mapped = (word_addr < wdog_pkg::REG_END);
  assign read_only = sel_id || sel_count || sel_state;
  assign lockable = sel_ctrl || sel_reload || sel_window || sel_warn || sel_resp || sel_clkmon;
  assign wdg_register = sel_ctrl || sel_reload || sel_window || sel_warn || sel_resp ||
      sel_key || sel_cause;

  // Until the first snapshot the block knows neither the lock nor whether a
  // command is still crossing: it takes no watchdog-domain write. Nor does
  // it while the power-on domain's synchronized view of the system reset is
  // low (two cycles after its release).
  assign busy = !snap_valid_i || cmd_busy_i || !sys_ok_i;
  assign locked = !snap_valid_i || snap_i.en;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < cmn_pkg::BUS_STRB_W; byte_idx++) begin
      strobe_bits[byte_idx*8+:8] = {8{req_i.wstrb[byte_idx]}};
    end
  end
  assign ones_written = req_i.wdata & strobe_bits;
  assign key_merged = ones_written[wdog_pkg::KEY_W-1:0];

  assign is_write = req_i.valid && req_i.write;
  // A lockable write waits for BUSY too: while a command crosses, the mirror
  // may not show the lock yet.
  assign blocked = (req_i.valid && !mapped) || (is_write && read_only) ||
      (is_write && lockable && (locked || busy)) || (is_write && wdg_register && busy);
  assign any_strobe = (req_i.wstrb != '0);
  assign take_write = is_write && !blocked && any_strobe;
  assign key_bad = sel_key && (key_merged != wdog_pkg::SERVICE_KEY1) &&
      (key_merged != wdog_pkg::SERVICE_KEY2);
  assign cause_bad = sel_cause && (key_merged != wdog_pkg::CAUSE_CLEAR_KEY);
  // A bad key is answered with an error and still sent: the watchdog judges
  // it; a bad cause-clear key is not sent.
  assign bad_access = blocked || (take_write && (key_bad || cause_bad));

  // A strobed write merged into a register's current value, masked to its
  // writable bits.
  function automatic cmn_pkg::bus_data_t merge(
      cmn_pkg::bus_data_t current, cmn_pkg::bus_data_t new_data, cmn_pkg::bus_strb_t strobes,
      cmn_pkg::bus_data_t mask);
    return cmn_pkg::apply_strobes(current, new_data, strobes) & mask;
  endfunction

  // -------------------------------------------------------------------------
  // Commands to the watchdog domain
  // -------------------------------------------------------------------------
  wdog_pkg::cmd_op_e  cmd_op;
  cmn_pkg::bus_data_t cmd_current;
  cmn_pkg::bus_data_t cmd_mask;
  cmn_pkg::bus_data_t cmd_word;

  always_comb begin
    cmd_op = wdog_pkg::OP_NONE;
    cmd_current = '0;
    cmd_mask = '0;
    if (sel_ctrl) begin
      cmd_op = wdog_pkg::OP_CTRL;
      cmd_current = cmn_pkg::bus_data_t'(snap_i.en);
      cmd_mask = wdog_pkg::CTRL_WMASK;
    end else if (sel_reload) begin
      cmd_op = wdog_pkg::OP_RELOAD;
      cmd_current = cmn_pkg::bus_data_t'(snap_i.reload);
      cmd_mask = wdog_pkg::CNT_WMASK;
    end else if (sel_window) begin
      cmd_op = wdog_pkg::OP_WINDOW;
      cmd_current = cmn_pkg::bus_data_t'(snap_i.window);
      cmd_mask = wdog_pkg::CNT_WMASK;
    end else if (sel_warn) begin
      cmd_op = wdog_pkg::OP_WARN;
      cmd_current = cmn_pkg::bus_data_t'(snap_i.warn);
      cmd_mask = wdog_pkg::CNT_WMASK;
    end else if (sel_resp) begin
      cmd_op = wdog_pkg::OP_RESP;
      cmd_current = cmn_pkg::bus_data_t'(snap_i.resp_len);
      cmd_mask = wdog_pkg::RESP_WMASK;
    end else if (sel_key) begin
      cmd_op   = wdog_pkg::OP_KEY;
      cmd_mask = wdog_pkg::KEY_WMASK;
    end else if (sel_cause) begin
      cmd_op   = wdog_pkg::OP_CAUSE_CLR;
      cmd_mask = wdog_pkg::KEY_WMASK;
    end
  end

  assign cmd_word = merge(cmd_current, req_i.wdata, req_i.wstrb, cmd_mask);
  // The command channel is cleared only by the power-on reset, so the
  // system reset gates it through sys_ok_i, its synchronous copy in that
  // reset domain (never the asynchronous reset itself, which could tear a
  // command): a request in the first two cycles of a system reset may still
  // be sent, none later.
  assign cmd_wr_o = sys_ok_i && take_write && wdg_register && !(sel_cause && cause_bad);
  assign cmd_o = '{op: cmd_op, data: cmd_word[wdog_pkg::CNT_W-1:0]};

  // -------------------------------------------------------------------------
  // Bus-domain registers, watchdog-clock monitor, status and interrupt
  // -------------------------------------------------------------------------
  wdog_pkg::clkmon_t clkmon_q;
  wdog_pkg::clkmon_t wclk_cnt_q;
  logic wclk_stop;
  cmn_pkg::bus_data_t irq_en_q;
  cmn_pkg::bus_data_t status_q;
  cmn_pkg::bus_data_t status_set;
  cmn_pkg::bus_data_t status_clr;
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clkmon_q <= CFG.clkmon_reset;
      irq_en_q <= '0;
    end else if (take_write) begin
      if (sel_clkmon) begin
        clkmon_q <= wdog_pkg::clkmon_t'(merge(cmn_pkg::bus_data_t'(clkmon_q), req_i.wdata,
                                              req_i.wstrb, wdog_pkg::CLKMON_WMASK));
      end
      if (sel_irq_en) begin
        irq_en_q <= merge(irq_en_q, req_i.wdata, req_i.wstrb, wdog_pkg::STATUS_MASK);
      end
    end
  end

  // Bus clocks since the last snapshot arrival, saturating at CLKMON.
  assign wclk_stop = (wclk_cnt_q >= clkmon_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wclk_cnt_q <= '0;
    end else if (snap_new_i) begin
      wclk_cnt_q <= '0;
    end else if (!wclk_stop) begin
      wclk_cnt_q <= wclk_cnt_q + WCLK_ONE;
    end
  end

  always_comb begin
    status_set = '0;
    status_set[wdog_pkg::ST_WARN] = snap_new_i && snap_i.warn_evt;
    status_set[wdog_pkg::ST_VIOL] = snap_new_i && snap_i.viol_evt;
    status_set[wdog_pkg::ST_WCLK] = wclk_stop;
  end
  assign status_clr = (take_write && sel_status) ? (ones_written & wdog_pkg::STATUS_MASK) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clr) | status_set;
      irq_q    <= |(status_q & irq_en_q);
    end
  end

  assign irq_o = irq_q;

  // -------------------------------------------------------------------------
  // Read data and the registered response
  // -------------------------------------------------------------------------
  cmn_pkg::bus_data_t state_word;
  cmn_pkg::bus_data_t rdata;
  logic rsp_valid_q;
  logic rsp_error_q;
  cmn_pkg::bus_data_t rsp_rdata_q;

  always_comb begin
    state_word = '0;
    state_word[wdog_pkg::STATE_EN] = snap_i.en;
    state_word[wdog_pkg::STATE_BUSY] = busy;
    state_word[wdog_pkg::STATE_SNAP_VALID] = snap_valid_i;
    state_word[wdog_pkg::STATE_WCLK_STOP] = wclk_stop;
    state_word[wdog_pkg::STATE_RST_REQ] = snap_i.rst_req;
    state_word[wdog_pkg::STATE_KEY_FIRST] = snap_i.key_first;
    state_word[wdog_pkg::STATE_BCLK_LOST] = snap_i.bclk_lost;
  end

  always_comb begin
    case (1'b1)
      sel_id:     rdata = ID_VALUE;
      sel_ctrl:   rdata = cmn_pkg::bus_data_t'(snap_i.en);
      sel_reload: rdata = cmn_pkg::bus_data_t'(snap_i.reload);
      sel_window: rdata = cmn_pkg::bus_data_t'(snap_i.window);
      sel_warn:   rdata = cmn_pkg::bus_data_t'(snap_i.warn);
      sel_resp:   rdata = cmn_pkg::bus_data_t'(snap_i.resp_len);
      sel_clkmon: rdata = cmn_pkg::bus_data_t'(clkmon_q);
      sel_count:  rdata = cmn_pkg::bus_data_t'(snap_i.cnt);
      sel_cause:  rdata = cmn_pkg::bus_data_t'(snap_i.cause);
      sel_state:  rdata = state_word;
      sel_status: rdata = status_q;
      sel_irq_en: rdata = irq_en_q;
      default:    rdata = '0;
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

`ifndef SYNTHESIS
  // verilog_format: off
  a_response_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> rsp_o.valid == $past(req_i.valid))
  else $error("wdog_regs: response not exactly one cycle after its request");

  a_rdata_only_on_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_o.valid && rsp_o.error |-> rsp_o.rdata == '0)
  else $error("wdog_regs: read data on an error response");

  a_no_command_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_wr_o |-> !busy)
  else $error("wdog_regs: a command sent while the previous one is crossing");

  a_no_config_while_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_wr_o && cmd_op inside {wdog_pkg::OP_CTRL, wdog_pkg::OP_RELOAD, wdog_pkg::OP_WINDOW,
                                wdog_pkg::OP_WARN, wdog_pkg::OP_RESP} |-> !locked)
  else $error("wdog_regs: a configuration command sent while locked");

  a_blocked_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    blocked |=> $stable(clkmon_q) && $stable(irq_en_q))
  else $error("wdog_regs: a refused write changed a register");
  // verilog_format: on
`endif

endmodule
