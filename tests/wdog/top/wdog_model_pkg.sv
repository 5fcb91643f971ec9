// Model of the whole wdog block, written from its specification: the
// watchdog core's cycle rules, both toggle handshakes flop by flop, the
// bus-side registers, errors, STATUS, irq and the watchdog-clock monitor,
// the three reset synchronizers and sys_ok, each domain stepped at its own
// edges.
package wdog_model_pkg;
  // The bench's clocks never share an instant, so a side reads the other's
  // state as it stands when it steps.

  typedef cmn_pkg::reg_req_t reg_req_t;
  typedef cmn_pkg::bus_data_t bus_data_t;
  typedef wdog_pkg::wdog_cfg_t wdog_cfg_t;

  // Widths, keys, offsets and bits as the specification gives them (typed
  // in here, not taken from the design's package).
  typedef logic [23:0] cnt_t;
  typedef logic [15:0] resp_t;
  typedef logic [15:0] clkmon_t;
  typedef logic [7:0] bclk_t;
  typedef logic [15:0] key_t;

  localparam key_t SERVICE_KEY1 = 16'hC35A;
  localparam key_t SERVICE_KEY2 = 16'h5AC3;
  localparam key_t CAUSE_CLEAR_KEY = 16'hC1EA;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_RELOAD = 12'h008;
  localparam logic [11:0] REG_WINDOW = 12'h00C;
  localparam logic [11:0] REG_WARN = 12'h010;
  localparam logic [11:0] REG_RESP = 12'h014;
  localparam logic [11:0] REG_CLKMON = 12'h018;
  localparam logic [11:0] REG_KEY = 12'h01C;
  localparam logic [11:0] REG_COUNT = 12'h020;
  localparam logic [11:0] REG_CAUSE = 12'h024;
  localparam logic [11:0] REG_STATE = 12'h028;
  localparam logic [11:0] REG_STATUS = 12'h02C;
  localparam logic [11:0] REG_IRQ_EN = 12'h030;
  localparam logic [11:0] REG_END = 12'h034;
  localparam logic [15:0] ID_TAG = 16'h5744;
  localparam logic [7:0] ID_VERSION = 8'h01;

  localparam int unsigned CTRL_EN = 0;
  localparam bus_data_t CTRL_WMASK = 32'h0000_0001;
  localparam bus_data_t CNT_WMASK = 32'h00FF_FFFF;
  localparam bus_data_t RESP_WMASK = 32'h0000_FFFF;
  localparam bus_data_t CLKMON_WMASK = 32'h0000_FFFF;

  // CAUSE bits: 0 EXPIRE, 1 EARLY, 2 BADKEY, 3 CMP, 4 BCLK.
  typedef struct packed {
    logic bclk;
    logic cmp;
    logic badkey;
    logic early;
    logic expire;
  } cause_t;
  localparam int unsigned CAUSE_EXPIRE = 0;
  localparam int unsigned CAUSE_EARLY = 1;
  localparam int unsigned CAUSE_BADKEY = 2;
  localparam int unsigned CAUSE_CMP = 3;
  localparam int unsigned CAUSE_BCLK = 4;

  localparam int unsigned ST_WARN = 0;
  localparam int unsigned ST_VIOL = 1;
  localparam int unsigned ST_WCLK = 2;
  localparam int unsigned ST_BITS = 3;

  localparam int unsigned STATE_EN = 0;
  localparam int unsigned STATE_BUSY = 1;
  localparam int unsigned STATE_SNAP_VALID = 2;
  localparam int unsigned STATE_WCLK_STOP = 3;
  localparam int unsigned STATE_RST_REQ = 4;
  localparam int unsigned STATE_KEY_FIRST = 5;
  localparam int unsigned STATE_BCLK_LOST = 6;

  // A command as the model carries it (the encoding is the model's own).
  typedef enum logic [2:0] {
    OP_CTRL,
    OP_RELOAD,
    OP_WINDOW,
    OP_WARN,
    OP_RESP,
    OP_KEY,
    OP_CAUSE_CLR
  } cmd_op_e;

  typedef struct packed {
    cmd_op_e op;
    cnt_t data;
  } cmd_t;

  // The snapshot word's fields (Architecture, Snapshot data).
  typedef struct packed {
    logic   cmd_done;
    logic   viol_evt;
    logic   warn_evt;
    logic   bclk_lost;
    logic   rst_req;
    logic   key_first;
    cause_t cause;
    logic   en;
    resp_t  resp_len;
    cnt_t   warn;
    cnt_t   window;
    cnt_t   reload;
    cnt_t   cnt;
  } snap_t;

  function automatic resp_t clamp_resp(resp_t written, resp_t floor_value);
    return (written < floor_value) ? floor_value : written;
  endfunction

  // What the core did in one watchdog cycle (for the bench's ledgers).
  typedef struct {
    bit judged;  // a KEY command was judged while enabled
    key_t key;
    bit was_first;
    cnt_t cnt;  // the counter in the judge cycle
    bit service;
    bit early;
    bit badkey;
    bit expire;
    bit cmp;
    bit bclk;
    bit viol;
    bit warn;
    bit clear;
    bit take;
    bit cmd;  // a command was in its judge cycle
    logic [2:0] op;
  } core_events_t;

  class wdog_model;
    wdog_cfg_t cfg;

    // ---------------------------------------------------------------------
    // Resets: raw pins and the three synchronizers (two stages each).
    // ---------------------------------------------------------------------
    bit rst_raw;
    bit por_raw;
    bit [1:0] bus_por_chain;
    bit [1:0] bus_sys_chain;
    bit [1:0] wd_chain;

    // ---------------------------------------------------------------------
    // Watchdog domain: the core.
    // ---------------------------------------------------------------------
    bit en_q;
    cnt_t reload_q;
    cnt_t window_q;
    cnt_t warn_q;
    resp_t resp_len_q;
    cnt_t cnt_q;
    cnt_t cnt_inv_q;
    bit first_q;
    cause_t cause_q;
    bit rst_req_q;
    resp_t rem_q;
    bclk_t bclk_cnt_q;
    bit warn_pend_q;
    bit viol_pend_q;
    // Watchdog side of the command channel.
    bit c_sync0;
    bit c_sync1;
    bit c_seen_q;
    bit c_valid_q;
    cmd_t c_cap_q;
    bit c_done_q;
    // Watchdog side of the snapshot channel.
    bit s_wreq_q;
    bit s_ack0;
    bit s_ack1;
    snap_t snap_q;

    // ---------------------------------------------------------------------
    // Bus domain, power-on reset: bus sides of both channels.
    // ---------------------------------------------------------------------
    cmd_t c_cmd_q;
    bit c_req_q;
    bit s_req0;
    bit s_req1;
    bit s_ack_q;
    snap_t mirror_q;
    bit s_new_q;
    bit s_valid_q;
    // sys_ok: the registers' synchronized system reset through a two-stage
    // synchronizer of this reset domain (Architecture, Resets); it gates the
    // command strobe and is part of BUSY.
    bit [1:0] sys_ok_chain;

    // ---------------------------------------------------------------------
    // Bus domain, system reset: registers.
    // ---------------------------------------------------------------------
    bit rsp_valid;
    bit rsp_error;
    bus_data_t rsp_rdata;
    bit [ST_BITS-1:0] status_q;
    bit [ST_BITS-1:0] irq_en_q;
    bit irq_q;
    clkmon_t clkmon_q;
    clkmon_t wclk_cnt_q;

    // The request answered by the response now on the pins, and whether
    // the command it sent (if any) was a second key.
    reg_req_t rsp_req;
    bit rsp_sent;
    cmd_t rsp_cmd;
    // Why the response now on the pins is an error (for the bench's cover
    // points): 0 unmapped, 1 read-only, 2 locked, 3 busy, 4 bad key,
    // 5 bad cause key.
    int unsigned rsp_error_kind;

    // Counts and the last cycle's events.
    core_events_t last_events;
    longint unsigned wd_steps;
    longint unsigned bus_steps;
    longint unsigned por_count;
    longint unsigned sys_count;
    int unsigned sys_streak;  // bus edges in a row with the registers running
    longint unsigned commands_sent;
    longint unsigned commands_judged;
    longint unsigned services;
    longint unsigned earlies;
    longint unsigned badkeys;
    longint unsigned expiries;
    longint unsigned cmps;
    longint unsigned bclks;
    longint unsigned violations;
    longint unsigned warnings;
    longint unsigned clears;
    longint unsigned takes;
    longint unsigned arrivals;
    longint unsigned wclk_sets;

    function new(wdog_cfg_t cfg_in);
      cfg = cfg_in;
      rst_raw = 1'b0;
      por_raw = 1'b0;
      bus_por_chain = '0;
      bus_sys_chain = '0;
      wd_chain = '0;
      wd_steps = 0;
      bus_steps = 0;
      por_count = 0;
      sys_count = 0;
      sys_streak = 0;
      commands_sent = 0;
      commands_judged = 0;
      services = 0;
      earlies = 0;
      badkeys = 0;
      expiries = 0;
      cmps = 0;
      bclks = 0;
      violations = 0;
      warnings = 0;
      clears = 0;
      takes = 0;
      arrivals = 0;
      wclk_sets = 0;
      reset_wd();
      reset_bus_por();
      reset_bus_sys();
    endfunction

    // ---------------------------------------------------------------------
    // Reset values (Architecture, Watchdog domain: the core; Resets).
    // ---------------------------------------------------------------------
    function void reset_wd();
      en_q = 1'b0;
      reload_q = cfg.reload_reset;
      window_q = cfg.window_reset;
      warn_q = cfg.warn_reset;
      resp_len_q = cfg.resp_len_reset;
      cnt_q = cfg.reload_reset;
      cnt_inv_q = ~cfg.reload_reset;
      first_q = 1'b0;
      cause_q = '0;
      rst_req_q = 1'b0;
      rem_q = '0;
      bclk_cnt_q = '0;
      warn_pend_q = 1'b0;
      viol_pend_q = 1'b0;
      c_sync0 = 1'b0;
      c_sync1 = 1'b0;
      c_seen_q = 1'b0;
      c_valid_q = 1'b0;
      c_cap_q = '0;
      c_done_q = 1'b0;
      s_wreq_q = 1'b0;
      s_ack0 = 1'b0;
      s_ack1 = 1'b0;
      snap_q = '0;
      last_events = '{default: 0};
    endfunction

    function void reset_bus_por();
      c_cmd_q = '0;
      c_req_q = 1'b0;
      s_req0 = 1'b0;
      s_req1 = 1'b0;
      s_ack_q = 1'b0;
      mirror_q = '0;
      s_new_q = 1'b0;
      s_valid_q = 1'b0;
      sys_ok_chain = '0;
    endfunction

    function void reset_bus_sys();
      rsp_valid = 1'b0;
      rsp_error = 1'b0;
      rsp_rdata = '0;
      rsp_req = '0;
      rsp_sent = 1'b0;
      rsp_cmd = '0;
      rsp_error_kind = 0;
      status_q = '0;
      irq_en_q = '0;
      irq_q = 1'b0;
      clkmon_q = cfg.clkmon_reset;
      wclk_cnt_q = '0;
      sys_streak = 0;
    endfunction

    // Raw reset pins: asserted asynchronously (the synchronizer chains and
    // their domains clear at once); released through the chains.
    function void set_resets(bit rst_n, bit por_n);
      if (!por_n && por_raw) begin
        bus_por_chain = '0;
        wd_chain = '0;
        reset_wd();
        reset_bus_por();
        por_count++;
      end
      if (!(rst_n && por_n) && (rst_raw && por_raw)) begin
        bus_sys_chain = '0;
        reset_bus_sys();
        sys_count++;
      end
      rst_raw = rst_n;
      por_raw = por_n;
    endfunction

    function bit wd_running();
      return wd_chain[1];
    endfunction

    function bit bus_running();
      return bus_sys_chain[1];
    endfunction

    function bit bus_por_running();
      return bus_por_chain[1];
    endfunction

    // sys_ok in the current bus cycle: low from the second bus edge after the
    // system reset asserts until the second bus edge after the registers
    // leave it (and during the power-on reset).
    function bit sys_ok();
      return sys_ok_chain[1];
    endfunction

    // ---------------------------------------------------------------------
    // Bus-side levels (Architecture, Bus domain).
    // ---------------------------------------------------------------------
    function bit busy();
      return !s_valid_q || (c_req_q != mirror_q.cmd_done) || !sys_ok();
    endfunction

    function bit locked();
      return !s_valid_q || mirror_q.en;
    endfunction

    function bit wclk_stop();
      return wclk_cnt_q >= clkmon_q;
    endfunction

    function bus_data_t state_word();
      bus_data_t word;
      word = '0;
      word[STATE_EN] = mirror_q.en;
      word[STATE_BUSY] = busy();
      word[STATE_SNAP_VALID] = s_valid_q;
      word[STATE_WCLK_STOP] = wclk_stop();
      word[STATE_RST_REQ] = mirror_q.rst_req;
      word[STATE_KEY_FIRST] = mirror_q.key_first;
      word[STATE_BCLK_LOST] = mirror_q.bclk_lost;
      return word;
    endfunction

    // Read data of a mapped word (Registers, Register map).
    function bus_data_t read_word(logic [11:0] word_addr);
      case (word_addr)
        REG_ID: return {ID_TAG, 8'h00, ID_VERSION};
        REG_CTRL: return 32'(mirror_q.en);
        REG_RELOAD: return 32'(mirror_q.reload);
        REG_WINDOW: return 32'(mirror_q.window);
        REG_WARN: return 32'(mirror_q.warn);
        REG_RESP: return 32'(mirror_q.resp_len);
        REG_CLKMON: return 32'(clkmon_q);
        REG_KEY: return '0;
        REG_COUNT: return 32'(mirror_q.cnt);
        REG_CAUSE: return 32'(mirror_q.cause);
        REG_STATE: return state_word();
        REG_STATUS: return 32'(status_q);
        REG_IRQ_EN: return 32'(irq_en_q);
        default: return '0;
      endcase
    endfunction

    static function bit is_wd_reg(logic [11:0] word_addr);
      return word_addr inside {REG_CTRL, REG_RELOAD, REG_WINDOW, REG_WARN, REG_RESP, REG_KEY,
                               REG_CAUSE};
    endfunction

    static function bit is_lock_reg(logic [11:0] word_addr);
      return word_addr inside {REG_CTRL, REG_RELOAD, REG_WINDOW, REG_WARN, REG_RESP, REG_CLKMON};
    endfunction

    // ---------------------------------------------------------------------
    // Bus edge: the registers answer the request sampled here (while they
    // are out of reset); the request's command, if it passes the checks, is
    // sent while sys_ok is high, the registers in reset or not (Architecture,
    // Resets); both channels' bus sides and sys_ok step.
    // ---------------------------------------------------------------------
    function void bus_edge(reg_req_t req);
      bit regs_run;
      bit por_run;
      bit send;
      cmd_t cmd;
      bit next_valid;
      bit next_error;
      bus_data_t next_rdata;
      bit [ST_BITS-1:0] set_bits;
      bit [ST_BITS-1:0] clear_bits;
      bit [ST_BITS-1:0] next_irq_en;
      clkmon_t next_clkmon;
      clkmon_t next_wclk_cnt;
      bit next_irq;
      bit arrive;
      bit sys_ok_now;
      logic [11:0] word_addr;
      bus_data_t merged;
      int unsigned error_kind;
      bus_steps++;
      regs_run = bus_sys_chain[1];
      por_run  = bus_por_chain[1];
      // Synchronizer chains shift a one in while their raw reset is high.
      if (por_raw) bus_por_chain = {bus_por_chain[0], 1'b1};
      if (rst_raw && por_raw) bus_sys_chain = {bus_sys_chain[0], 1'b1};
      // Values of the request cycle (before this edge).
      sys_ok_now = sys_ok();
      send = 1'b0;
      cmd = '0;
      begin
        // The checks and the command use only the mirror, the channel and
        // sys_ok (power-on domain); the register values they read while in
        // reset are not committed.
        error_kind  = 0;
        word_addr   = {req.addr[11:2], 2'b00};
        next_valid  = req.valid;
        next_error  = 1'b0;
        next_rdata  = '0;
        clear_bits  = '0;
        next_irq_en = irq_en_q;
        next_clkmon = clkmon_q;
        if (req.valid) begin
          if (word_addr >= REG_END) begin
            next_error = 1'b1;
            error_kind = 0;
          end else if (!req.write) begin
            next_rdata = read_word(word_addr);
          end else if (word_addr inside {REG_ID, REG_COUNT, REG_STATE}) begin
            next_error = 1'b1;
            error_kind = 1;
          end else if (is_lock_reg(word_addr) && locked()) begin
            next_error = 1'b1;
            error_kind = 2;
          end else if ((is_lock_reg(word_addr) || is_wd_reg(word_addr)) && busy()) begin
            // A lockable register (CLKMON too) waits for BUSY as well: a
            // command in flight may be the one that locks (Bus errors 3).
            next_error = 1'b1;
            error_kind = 3;
          end else if (req.wstrb == '0) begin
            // No strobe: nothing changes, nothing is sent, no error.
          end else begin
            case (word_addr)
              REG_CTRL: begin
                merged = cmn_pkg::apply_strobes(32'(mirror_q.en), req.wdata, req.wstrb) &
                    CTRL_WMASK;
                send = 1'b1;
                cmd = '{op: OP_CTRL, data: cnt_t'(merged)};
              end
              REG_RELOAD: begin
                merged = cmn_pkg::apply_strobes(32'(mirror_q.reload), req.wdata, req.wstrb) &
                    CNT_WMASK;
                send = 1'b1;
                cmd = '{op: OP_RELOAD, data: cnt_t'(merged)};
              end
              REG_WINDOW: begin
                merged = cmn_pkg::apply_strobes(32'(mirror_q.window), req.wdata, req.wstrb) &
                    CNT_WMASK;
                send = 1'b1;
                cmd = '{op: OP_WINDOW, data: cnt_t'(merged)};
              end
              REG_WARN: begin
                merged = cmn_pkg::apply_strobes(32'(mirror_q.warn), req.wdata, req.wstrb) &
                    CNT_WMASK;
                send = 1'b1;
                cmd = '{op: OP_WARN, data: cnt_t'(merged)};
              end
              REG_RESP: begin
                merged = cmn_pkg::apply_strobes(32'(mirror_q.resp_len), req.wdata, req.wstrb) &
                    RESP_WMASK;
                send = 1'b1;
                cmd = '{op: OP_RESP, data: cnt_t'(merged)};
              end
              REG_CLKMON: begin
                merged = cmn_pkg::apply_strobes(32'(clkmon_q), req.wdata, req.wstrb) & CLKMON_WMASK;
                next_clkmon = clkmon_t'(merged);
              end
              REG_KEY: begin
                merged = cmn_pkg::apply_strobes('0, req.wdata, req.wstrb);
                // A bad key is an error and is sent, so the watchdog
                // judges it (Registers, Bus errors 5).
                send = 1'b1;
                cmd = '{op: OP_KEY, data: cnt_t'(merged[15:0])};
                next_error = !(merged[15:0] inside {SERVICE_KEY1, SERVICE_KEY2});
                error_kind = 4;
              end
              REG_CAUSE: begin
                merged = cmn_pkg::apply_strobes('0, req.wdata, req.wstrb);
                if (merged[15:0] == CAUSE_CLEAR_KEY) begin
                  send = 1'b1;
                  cmd  = '{op: OP_CAUSE_CLR, data: cnt_t'(merged[15:0])};
                end else begin
                  next_error = 1'b1;
                  error_kind = 5;
                end
              end
              REG_STATUS: begin
                merged = cmn_pkg::apply_strobes('0, req.wdata, req.wstrb);
                clear_bits = merged[ST_BITS-1:0];
              end
              REG_IRQ_EN: begin
                merged = cmn_pkg::apply_strobes(32'(irq_en_q), req.wdata, req.wstrb);
                next_irq_en = merged[ST_BITS-1:0];
              end
              default: ;
            endcase
          end
        end
      end
      if (regs_run) begin
        set_bits = '0;
        set_bits[ST_WARN] = s_new_q && mirror_q.warn_evt;
        set_bits[ST_VIOL] = s_new_q && mirror_q.viol_evt;
        set_bits[ST_WCLK] = wclk_stop();
        if (wclk_stop() && !status_q[ST_WCLK]) wclk_sets++;
        next_irq = |(status_q & irq_en_q);
        if (s_new_q) next_wclk_cnt = '0;
        else if (wclk_cnt_q >= clkmon_q) next_wclk_cnt = wclk_cnt_q;
        else next_wclk_cnt = wclk_cnt_q + 1'b1;
        // Commit the registers.
        rsp_valid = next_valid;
        rsp_error = next_error;
        rsp_rdata = next_error || req.write ? '0 : next_rdata;
        rsp_req = req;
        rsp_sent = send;
        rsp_cmd = cmd;
        rsp_error_kind = error_kind;
        status_q = (status_q & ~clear_bits) | set_bits;
        irq_en_q = next_irq_en;
        irq_q = next_irq;
        clkmon_q = next_clkmon;
        wclk_cnt_q = next_wclk_cnt;
        if (sys_streak < 1000) sys_streak++;
      end else begin
        sys_streak = 0;
      end
      if (por_run) begin
        // Command channel, bus side (taken only while not busy; the
        // registers never send otherwise).
        if (send && sys_ok_now && c_req_q == mirror_q.cmd_done) begin
          c_cmd_q = cmd;
          c_req_q = !c_req_q;
          commands_sent++;
        end
        // Snapshot channel, bus side.
        arrive  = s_req1 != s_ack_q;
        s_ack_q = s_req1;
        s_req1  = s_req0;
        s_req0  = s_wreq_q;
        s_new_q = arrive;
        if (arrive) begin
          mirror_q  = snap_q;
          s_valid_q = 1'b1;
          arrivals++;
        end
        // sys_ok's two stages sample the registers' synchronized reset as it
        // stood before this edge.
        sys_ok_chain = {sys_ok_chain[0], regs_run};
      end
    endfunction

    // ---------------------------------------------------------------------
    // Watchdog edge: the core's rules (Architecture, Watchdog domain) and
    // both channels' watchdog sides.
    // ---------------------------------------------------------------------
    function void wd_edge();
      core_events_t ev;
      bit run;
      bit key_valid;
      key_t key;
      bit k1;
      bit k2;
      bit load;
      bit arrive;
      bit take;
      snap_t data;
      bclk_t timeout;
      run = wd_chain[1];
      if (por_raw) wd_chain = {wd_chain[0], 1'b1};
      if (!run) begin
        last_events = '{default: 0};
        return;
      end
      wd_steps++;
      ev = '{default: 0};
      timeout = cfg.bclk_timeout;
      take = s_ack1 == s_wreq_q;
      ev.take = take;
      ev.cmd = c_valid_q;
      ev.op = c_cap_q.op;
      key_valid = c_valid_q && c_cap_q.op == OP_KEY;
      key = c_cap_q.data[15:0];
      k1 = key == SERVICE_KEY1;
      k2 = key == SERVICE_KEY2;
      ev.judged = en_q && key_valid;
      ev.key = key;
      ev.was_first = first_q;
      ev.cnt = cnt_q;
      ev.service = ev.judged && k2 && first_q && cnt_q != 0 && cnt_q <= window_q;
      ev.early = ev.judged && k2 && first_q && cnt_q > window_q;
      ev.badkey = ev.judged && !(k1 && !first_q) && !(k2 && first_q);
      ev.expire = en_q && cnt_q == 0;
      ev.cmp = en_q && cnt_q != ~cnt_inv_q;
      ev.bclk = en_q && timeout != 0 && !take && bclk_cnt_q == timeout - 1'b1;
      ev.viol = ev.expire || ev.early || ev.badkey || ev.cmp || ev.bclk;
      ev.warn = en_q && !rst_req_q && warn_q != 0 && cnt_q == warn_q;
      ev.clear = c_valid_q && c_cap_q.op == OP_CAUSE_CLR && c_cap_q.data[15:0] == CAUSE_CLEAR_KEY;
      // Snapshot data of this cycle.
      data.cmd_done = c_done_q;
      data.viol_evt = viol_pend_q || ev.viol;
      data.warn_evt = warn_pend_q || ev.warn;
      data.bclk_lost = timeout != 0 && bclk_cnt_q == timeout;
      data.rst_req = rst_req_q;
      data.key_first = first_q;
      data.cause = cause_q;
      data.en = en_q;
      data.resp_len = resp_len_q;
      data.warn = warn_q;
      data.window = window_q;
      data.reload = reload_q;
      data.cnt = cnt_q;
      // Tallies.
      if (c_valid_q) commands_judged++;
      if (ev.service) services++;
      if (ev.early) earlies++;
      if (ev.badkey) badkeys++;
      if (ev.expire) expiries++;
      if (ev.cmp) cmps++;
      if (ev.bclk) bclks++;
      if (ev.viol) violations++;
      if (ev.warn) warnings++;
      if (ev.clear) clears++;
      if (take) takes++;
      // Next state of the core.
      load = !en_q || ev.viol || ev.service || rst_req_q;
      begin
        bit next_first;
        bit next_rst_req;
        resp_t next_rem;
        cause_t next_cause;
        bclk_t next_bclk_cnt;
        if (!en_q || ev.viol) next_first = 1'b0;
        else if (key_valid) next_first = k1 && !first_q;
        else next_first = first_q;
        if (ev.viol) begin
          next_rst_req = 1'b1;
          next_rem = resp_len_q - 1'b1;
        end else if (rem_q != 0) begin
          next_rst_req = 1'b1;
          next_rem = rem_q - 1'b1;
        end else begin
          next_rst_req = 1'b0;
          next_rem = '0;
        end
        next_cause = (ev.clear ? cause_t'('0) : cause_q) |
            cause_t'({ev.bclk, ev.cmp, ev.badkey, ev.early, ev.expire});
        if (take || timeout == 0) next_bclk_cnt = '0;
        else if (int'(bclk_cnt_q) + 1 > int'(timeout)) next_bclk_cnt = timeout;
        else next_bclk_cnt = bclk_cnt_q + 1'b1;
        if (load) begin
          cnt_q = reload_q;
          cnt_inv_q = ~reload_q;
        end else begin
          cnt_q = cnt_q - 1'b1;
          cnt_inv_q = cnt_inv_q + 1'b1;
        end
        // Configuration commands apply only while disabled.
        if (c_valid_q && !en_q) begin
          case (c_cap_q.op)
            OP_CTRL:   if (c_cap_q.data[CTRL_EN]) en_q = 1'b1;
            OP_RELOAD: reload_q = c_cap_q.data;
            OP_WINDOW: window_q = c_cap_q.data;
            OP_WARN:   warn_q = c_cap_q.data;
            OP_RESP:   resp_len_q = clamp_resp(c_cap_q.data[15:0], cfg.resp_len_min);
            default:   ;
          endcase
        end
        first_q = next_first;
        rst_req_q = next_rst_req;
        rem_q = next_rem;
        cause_q = next_cause;
        bclk_cnt_q = next_bclk_cnt;
        warn_pend_q = take ? 1'b0 : (warn_pend_q || ev.warn);
        viol_pend_q = take ? 1'b0 : (viol_pend_q || ev.viol);
      end
      // Command channel, watchdog side.
      arrive = c_sync1 != c_seen_q;
      c_done_q = c_done_q ^ c_valid_q;
      c_seen_q = c_sync1;
      c_sync1 = c_sync0;
      c_sync0 = c_req_q;
      c_valid_q = arrive;
      if (arrive) c_cap_q = c_cmd_q;
      // Snapshot channel, watchdog side.
      if (take) begin
        snap_q   = data;
        s_wreq_q = !s_wreq_q;
      end
      s_ack1 = s_ack0;
      s_ack0 = s_ack_q;
      last_events = ev;
    endfunction

    // An upset of one bit of the second counter copy (the bench flips the
    // design's flop in the same watchdog cycle).
    function void upset_cnt_inv(int unsigned bit_idx);
      cnt_inv_q ^= cnt_t'(1) << bit_idx;
    endfunction
  endclass

endpackage
