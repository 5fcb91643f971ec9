// Cycle models of brake, written from its specification (Architecture,
// timing rules 1 to 16; Registers): one class per unit, and the block
// model that wires them as the block diagram does and holds the registers.
package brake_tb_model_pkg;

  // Every counter saturates at the largest value of a time register.
  localparam longint unsigned TIME_SAT = (64'd1 << 28) - 1;
  localparam int unsigned CHOP_STEPS = 32;

  // Register offsets, key and ID, from the specification's register map.
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_IRQ_EN = 12'h00C;
  localparam logic [11:0] A_CAUSE = 12'h010;
  localparam logic [11:0] A_STATE = 12'h014;
  localparam logic [11:0] A_CLEAR = 12'h018;
  localparam logic [11:0] A_DISC = 12'h020;
  localparam logic [11:0] A_SETTLE = 12'h024;
  localparam logic [11:0] A_PULLIN = 12'h028;
  localparam logic [11:0] A_STEP = 12'h02C;
  localparam logic [11:0] A_DUTY = 12'h030;
  localparam logic [11:0] A_TP_PERIOD = 12'h034;
  localparam logic [11:0] A_TP_WIDTH = 12'h038;
  localparam logic [11:0] A_HB = 12'h03C;
  localparam logic [31:0] KEY = 32'h5AFE_B4A7;
  localparam logic [31:0] ID_WORD = 32'h4252_0001;

  // Cause record bits (CAUSE, STATUS, IRQ_EN).
  localparam int unsigned C_POR = 0;
  localparam int unsigned C_DISC_A = 1;
  localparam int unsigned C_DISC_B = 2;
  localparam int unsigned C_RB_A = 3;
  localparam int unsigned C_RB_B = 4;
  localparam int unsigned C_TP_A = 5;
  localparam int unsigned C_TP_B = 6;
  localparam int unsigned C_HB = 7;
  localparam int unsigned C_CFG = 8;
  localparam int unsigned C_LATCH = 9;
  localparam int unsigned NUM_CAUSES = 10;
  typedef logic [NUM_CAUSES-1:0] cause_vec_t;

  localparam int unsigned ST_OFF = 0;
  localparam int unsigned ST_PULLIN = 1;
  localparam int unsigned ST_HOLD = 2;

  function automatic string cause_name(int unsigned idx);
    case (idx)
      C_POR: return "por";
      C_DISC_A: return "disc_a";
      C_DISC_B: return "disc_b";
      C_RB_A: return "rb_a";
      C_RB_B: return "rb_b";
      C_TP_A: return "tp_a";
      C_TP_B: return "tp_b";
      C_HB: return "hb";
      C_CFG: return "cfg";
      default: return "latch";
    endcase
  endfunction

  function automatic longint unsigned sat_inc(longint unsigned value);
    return (value >= TIME_SAT) ? TIME_SAT : value + 1;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] current, logic [31:0] wdata,
                                        logic [3:0] wstrb);
    logic [31:0] merged;
    merged = current;
    for (int b = 0; b < 4; b++) if (wstrb[b]) merged[b*8+:8] = wdata[b*8+:8];
    return merged;
  endfunction

  function automatic longint unsigned clamp(longint unsigned value, longint unsigned floor_value,
                                            longint unsigned ceiling_value);
    if (value < floor_value) return floor_value;
    if (value > ceiling_value) return ceiling_value;
    return value;
  endfunction

  // The configuration the bench gives the block, as plain numbers.
  typedef struct {
    int unsigned cmd_filt;
    int unsigned fb_filt;
    longint unsigned lo[8];
    longint unsigned hi[8];
    longint unsigned rst[8];
  } model_cfg_t;

  // Index of each timing register in model_cfg_t and in a timing set.
  localparam int unsigned T_DISC = 0;
  localparam int unsigned T_SETTLE = 1;
  localparam int unsigned T_PULLIN = 2;
  localparam int unsigned T_STEP = 3;
  localparam int unsigned T_DUTY = 4;
  localparam int unsigned T_TP_PERIOD = 5;
  localparam int unsigned T_TP_WIDTH = 6;
  localparam int unsigned T_HB = 7;

  function automatic model_cfg_t cfg_of(brake_pkg::brake_cfg_t cfg);
    model_cfg_t m;
    m.cmd_filt = cfg.cmd_filt;
    m.fb_filt = cfg.fb_filt;
    m.lo = '{
        cfg.disc_min,
        cfg.settle_min,
        cfg.pullin_min,
        cfg.step_min,
        cfg.duty_min,
        cfg.tp_period_min,
        cfg.tp_width_min,
        cfg.hb_min
    };
    m.hi = '{
        cfg.disc_max,
        cfg.settle_max,
        cfg.pullin_max,
        cfg.step_max,
        cfg.duty_max,
        cfg.tp_period_max,
        cfg.tp_width_max,
        cfg.hb_max
    };
    m.rst = '{
        cfg.disc_reset,
        cfg.settle_reset,
        cfg.pullin_reset,
        cfg.step_reset,
        cfg.duty_reset,
        cfg.tp_period_reset,
        cfg.tp_width_reset,
        cfg.hb_reset
    };
    return m;
  endfunction

  // Field width of each timing register: 28 bits, HOLD_STEP 16, HOLD_DUTY 6.
  function automatic logic [31:0] field_mask(int unsigned idx);
    if (idx == T_STEP) return 32'h0000_FFFF;
    if (idx == T_DUTY) return 32'h0000_003F;
    return 32'h0FFF_FFFF;
  endfunction

  // Register offset of a timing register, and the reverse (-1 if none).
  function automatic logic [11:0] timing_addr(int unsigned idx);
    return (idx == T_HB) ? A_HB : 12'h020 + 12'(4 * idx);
  endfunction

  function automatic int timing_index(logic [11:0] word);
    for (int i = 0; i < 8; i++) if (timing_addr(i) == word) return i;
    return -1;
  endfunction

  // -------------------------------------------------------------------------
  // Rule 1: two-flop synchronizer, reset 0
  // -------------------------------------------------------------------------
  class sync_model;
    bit first;
    bit out;
    function new();
      reset();
    endfunction
    function void reset();
      first = 1'b0;
      out   = 1'b0;
    endfunction
    function void step(bit pin);
      out   = first;
      first = pin;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Rule 2: level filter of length len
  // -------------------------------------------------------------------------
  class filter_model;
    int unsigned len;
    bit level;
    int unsigned run;
    function new(int unsigned len_in);
      len = len_in;
      reset();
    endfunction
    function void reset();
      level = 1'b0;
      run   = 0;
    endfunction
    function void step(bit sample);
      bit level_next;
      int unsigned run_next;
      level_next = (sample != level && run + 1 >= len) ? sample : level;
      run_next = (sample == level || run + 1 >= len) ? 0 : run + 1;
      level = level_next;
      run = run_next;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Rules 1 to 4: one channel's view of both commands, discrepancy timer
  // -------------------------------------------------------------------------
  class view_model;
    sync_model sync_cmd[2];
    filter_model filt_cmd[2];
    longint unsigned dcnt;
    function new(int unsigned cmd_filt);
      for (int i = 0; i < 2; i++) begin
        sync_cmd[i] = new();
        filt_cmd[i] = new(cmd_filt);
      end
      dcnt = 0;
    endfunction
    function void reset();
      for (int i = 0; i < 2; i++) begin
        sync_cmd[i].reset();
        filt_cmd[i].reset();
      end
      dcnt = 0;
    endfunction
    function bit cmd(int i);
      return filt_cmd[i].level;
    endfunction
    function bit release_now();
      return cmd(0) && cmd(1);
    endfunction
    function bit engage_now();
      return !cmd(0) && !cmd(1);
    endfunction
    function bit disc_fault(longint unsigned disc_time);
      return (cmd(0) != cmd(1)) && dcnt >= disc_time;
    endfunction
    function void step(bit pin_a, bit pin_b);
      dcnt = (cmd(0) != cmd(1)) ? sat_inc(dcnt) : 0;
      for (int i = 0; i < 2; i++) filt_cmd[i].step(sync_cmd[i].out);
      sync_cmd[0].step(pin_a);
      sync_cmd[1].step(pin_b);
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Rule 5: sequencer; chop = 1 for channel B
  // -------------------------------------------------------------------------
  class seq_model;
    bit chop_en;
    int unsigned state;
    longint unsigned pcnt;
    longint unsigned scnt;
    int unsigned phase;
    bit sw;
    bit chop;
    bit stable;
    function new(bit chop_in);
      chop_en = chop_in;
      reset();
    endfunction
    function void reset();
      state = ST_OFF;
      pcnt = 0;
      scnt = 0;
      phase = 0;
      sw = 1'b0;
      chop = 1'b0;
      stable = 1'b0;
    endfunction
    function bit run();
      return state == ST_PULLIN || state == ST_HOLD;
    endfunction
    function void step(bit release_in, bit kill, bit tp, longint unsigned pullin,
                       longint unsigned hold_step, longint unsigned hold_duty);
      bit go;
      bit wrap;
      bit on;
      bit stay;
      int unsigned state_next;
      go = release_in && !kill;
      wrap = scnt + 1 >= hold_step;
      on = go && (state == ST_PULLIN ||
                  (state == ST_HOLD && (!chop_en || longint'(phase) < hold_duty)));
      if (!go) state_next = ST_OFF;
      else if (state == ST_OFF) state_next = ST_PULLIN;
      else if (state == ST_PULLIN && pcnt + 1 >= pullin) state_next = ST_HOLD;
      else state_next = state;
      pcnt = (go && state == ST_PULLIN) ? sat_inc(pcnt) : 0;
      if (chop_en) begin
        stay = go && state == ST_HOLD;
        stable = go && state == ST_HOLD && wrap &&
            (longint'(phase) + 1 == hold_duty || phase == CHOP_STEPS - 1);
        chop = go && state == ST_HOLD;
        if (!stay) begin
          scnt  = 0;
          phase = 0;
        end else if (wrap) begin
          scnt  = 0;
          phase = (phase >= CHOP_STEPS - 1) ? 0 : phase + 1;
        end else begin
          scnt = scnt + 1;
        end
      end
      sw = on && !tp;
      state = state_next;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Rules 1, 2, 10: readback of one switch
  // -------------------------------------------------------------------------
  class readback_model;
    sync_model sync_fb;
    filter_model filt_fb;
    bit sw_d;
    longint unsigned age;
    function new(int unsigned fb_filt);
      sync_fb = new();
      filt_fb = new(fb_filt);
      reset();
    endfunction
    function void reset();
      sync_fb.reset();
      filt_fb.reset();
      sw_d = 1'b0;
      age  = 0;
    endfunction
    function bit fb();
      return filt_fb.level;
    endfunction
    function bit fault(bit sw, bit chop, bit stable, longint unsigned settle);
      longint unsigned age_now;
      age_now = (sw != sw_d) ? 0 : age;
      return age_now >= settle && fb() != sw && (!chop || stable);
    endfunction
    function void step(bit pin, bit sw);
      age  = (sw != sw_d) ? 1 : sat_inc(age);
      sw_d = sw;
      filt_fb.step(sync_fb.out);
      sync_fb.step(pin);
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Rule 11: test pulses of one switch; slot 1 for channel B
  // -------------------------------------------------------------------------
  class tpulse_model;
    bit slot;
    longint unsigned tcnt;
    bit pend;
    bit fell;
    function new(bit slot_in);
      slot = slot_in;
      reset();
    endfunction
    function void reset();
      tcnt = 0;
      pend = 1'b0;
      fell = 1'b0;
    endfunction
    static function longint unsigned start_of(bit slot_in, longint unsigned period);
      return slot_in ? (period >> 2) + (period >> 1) : (period >> 2);
    endfunction
    static function longint signed check_of(bit slot_in, longint unsigned period);
      return slot_in ? longint'(period) - 1 : longint'(period >> 1) - 1;
    endfunction
    function bit pulse(bit run, longint unsigned period, longint unsigned width);
      return run && start_of(slot, period) <= tcnt && tcnt < start_of(slot, period) + width;
    endfunction
    function bit fault(bit run, bit fb, longint unsigned period);
      return run && pend && longint'(tcnt) == check_of(slot, period) && fb && !fell;
    endfunction
    function void step(bit run, bit fb, longint unsigned period);
      bit at_check;
      at_check = longint'(tcnt) == check_of(slot, period);
      fell = run && pend && !at_check && (fell || !fb);
      pend = run && (tcnt == start_of(slot, period) || (pend && !at_check));
      tcnt = run ? ((tcnt + 1 >= period) ? 0 : tcnt + 1) : 0;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Rules 1, 12: heartbeat monitor
  // -------------------------------------------------------------------------
  class heartbeat_model;
    sync_model sync_hb;
    bit hd;
    longint unsigned hcnt;
    function new();
      sync_hb = new();
      reset();
    endfunction
    function void reset();
      sync_hb.reset();
      hd   = 1'b0;
      hcnt = 0;
    endfunction
    function bit hs();
      return sync_hb.out;
    endfunction
    function bit fault(longint unsigned timeout);
      return hs() == hd && hcnt >= timeout;
    endfunction
    function void step(bit pin);
      hcnt = (hs() != hd) ? 0 : sat_inc(hcnt);
      hd   = hs();
      sync_hb.step(pin);
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Rules 13 to 15: fault latches, cause record
  // -------------------------------------------------------------------------
  class fault_model;
    bit latch[2];
    cause_vec_t cause;
    function new();
      reset();
    endfunction
    function void reset();
      latch[0] = 1'b1;
      latch[1] = 1'b1;
      cause = cause_vec_t'(1) << C_POR;
    endfunction
    // det_o: the input detections with por 0 and latch = the latches differ.
    function cause_vec_t det(cause_vec_t det_in);
      cause_vec_t d;
      d = det_in;
      d[C_POR] = 1'b0;
      d[C_LATCH] = latch[0] != latch[1];
      return d;
    endfunction
    function bit kill(int ch, cause_vec_t det_in);
      return latch[ch] || (|det(det_in));
    endfunction
    function void step(cause_vec_t det_in, bit clear, bit engage_a, bit engage_b);
      cause_vec_t d;
      bit any;
      d = det(det_in);
      any = |d;
      latch[0] = any ? 1'b1 : latch[0] && !(clear && engage_a);
      latch[1] = any ? 1'b1 : latch[1] && !(clear && engage_b);
      if (any && (cause == '0 || clear)) cause = d;
      else if (clear && !any) cause = '0;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // The block: both channels (two views, sequencers, readbacks, test
  // pulses), heartbeat, fault controller, registers, reset synchronizer
  // -------------------------------------------------------------------------
  class block_model;
    model_cfg_t cfg;
    view_model views[2];
    seq_model seqs[2];
    readback_model rbs[2];
    tpulse_model tps[2];
    heartbeat_model hb;
    fault_model flt;
    // Timing copies: [channel][T_DISC..T_TP_WIDTH]; HB_TIMEOUT held once.
    longint unsigned copy[2][7];
    longint unsigned hb_timeout;
    bit lock;
    cause_vec_t irq_en;
    cause_vec_t status;
    bit irq;
    bit rsp_valid;
    logic [31:0] rsp_rdata;
    bit rsp_error;
    // Rising edges seen with rst_ni high since the last reset (the reset
    // synchronizer releases after two of them).
    int unsigned rs_count;
    // What the last edge did, for the bench's ledgers.
    cause_vec_t last_det;
    bit last_det_any;
    bit last_clear;
    bit last_go[2];
    bit last_tp[2];
    bit prev_tp[2];
    bit last_rel[2];
    bit last_kill[2];
    int unsigned last_state[2];
    longint unsigned last_pcnt[2];
    bit last_active;

    function new(model_cfg_t cfg_in);
      cfg = cfg_in;
      for (int ch = 0; ch < 2; ch++) begin
        views[ch] = new(cfg.cmd_filt);
        seqs[ch]  = new(ch == 1);
        rbs[ch]   = new(cfg.fb_filt);
        tps[ch]   = new(ch == 1);
      end
      hb  = new();
      flt = new();
      reset();
    endfunction

    function void reset();
      for (int ch = 0; ch < 2; ch++) begin
        views[ch].reset();
        seqs[ch].reset();
        rbs[ch].reset();
        tps[ch].reset();
        for (int i = 0; i < 7; i++) copy[ch][i] = cfg.rst[i];
      end
      hb.reset();
      flt.reset();
      hb_timeout = cfg.rst[T_HB];
      lock = 1'b0;
      irq_en = '0;
      status = cause_vec_t'(1) << C_POR;
      irq = 1'b0;
      rsp_valid = 1'b0;
      rsp_rdata = '0;
      rsp_error = 1'b0;
      rs_count = 0;
      last_det = '0;
      last_det_any = 1'b0;
      last_clear = 1'b0;
      last_go = '{1'b0, 1'b0};
      last_tp = '{1'b0, 1'b0};
      prev_tp = '{1'b0, 1'b0};
      last_rel = '{1'b0, 1'b0};
      last_kill = '{1'b0, 1'b0};
      last_state = '{ST_OFF, ST_OFF};
      last_pcnt = '{0, 0};
      last_active = 1'b0;
    endfunction

    // Out of reset: the block's flops take their edges.
    function bit running();
      return rs_count >= 2;
    endfunction

    function bit sw(int ch);
      return seqs[ch].sw;
    endfunction

    function bit fault_o();
      return flt.latch[0] || flt.latch[1];
    endfunction

    function logic [15:0] state_word();
      logic [15:0] w;
      w = '0;
      w[1:0] = 2'(seqs[0].state);
      w[3:2] = 2'(seqs[1].state);
      w[4] = seqs[0].sw;
      w[5] = seqs[1].sw;
      w[6] = flt.latch[0];
      w[7] = flt.latch[1];
      w[8] = views[0].cmd(0);
      w[9] = views[0].cmd(1);
      w[10] = views[1].cmd(0);
      w[11] = views[1].cmd(1);
      w[12] = rbs[0].fb();
      w[13] = rbs[1].fb();
      w[14] = hb.hs();
      w[15] = lock;
      return w;
    endfunction

    function bit cfg_mismatch();
      for (int i = 0; i < 7; i++) if (copy[0][i] != copy[1][i]) return 1'b1;
      return 1'b0;
    endfunction

    // Detections of this cycle, as det_i of the fault controller.
    function cause_vec_t detections();
      cause_vec_t d;
      bit run[2];
      d = '0;
      for (int ch = 0; ch < 2; ch++) run[ch] = seqs[ch].run();
      d[C_DISC_A] = views[0].disc_fault(copy[0][T_DISC]);
      d[C_DISC_B] = views[1].disc_fault(copy[1][T_DISC]);
      d[C_RB_A] = rbs[0].fault(seqs[0].sw, seqs[0].chop, seqs[0].stable, copy[0][T_SETTLE]);
      d[C_RB_B] = rbs[1].fault(seqs[1].sw, seqs[1].chop, seqs[1].stable, copy[1][T_SETTLE]);
      d[C_TP_A] = tps[0].fault(run[0], rbs[0].fb(), copy[0][T_TP_PERIOD]);
      d[C_TP_B] = tps[1].fault(run[1], rbs[1].fb(), copy[1][T_TP_PERIOD]);
      d[C_HB] = hb.fault(hb_timeout);
      d[C_CFG] = cfg_mismatch();
      return d;
    endfunction

    function bit mapped(logic [11:0] word);
      return word <= A_CLEAR || (word >= A_DISC && word <= A_HB);
    endfunction

    function logic [31:0] read_value(logic [11:0] word);
      int idx;
      case (word)
        A_ID: return ID_WORD;
        A_CTRL: return {31'd0, lock};
        A_STATUS: return 32'(status);
        A_IRQ_EN: return 32'(irq_en);
        A_CAUSE: return 32'(flt.cause);
        A_STATE: return {16'd0, state_word()};
        A_CLEAR: return 32'd0;
        default: begin
          idx = timing_index(word);
          if (idx == int'(T_HB)) return 32'(hb_timeout);
          if (idx >= 0) return 32'(copy[0][idx]);
          return 32'd0;
        end
      endcase
    endfunction

    // Would this request be answered with an error in this cycle.
    function bit request_error(cmn_pkg::reg_req_t req, bit clear);
      logic [11:0] word;
      word = {req.addr[11:2], 2'b00};
      if (!mapped(word)) return 1'b1;
      if (!req.write) return 1'b0;
      if (word == A_ID || word == A_CAUSE || word == A_STATE) return 1'b1;
      if (lock && (word == A_CTRL || timing_index(word) >= 0)) return 1'b1;
      if (word == A_CLEAR && !clear) return 1'b1;
      return 1'b0;
    endfunction

    // The rising edge that ends the cycle: rst the reset level it sees,
    // req the request of the cycle, the pins it samples.
    function void edge_step(bit rst_high, cmn_pkg::reg_req_t req, bit cmd_a, bit cmd_b, bit hb_pin,
                            bit fb_a, bit fb_b);
      cause_vec_t det_in;
      cause_vec_t det;
      bit any;
      bit clear;
      bit kill[2];
      bit run[2];
      bit tp[2];
      bit fbf[2];
      bit sw_now[2];
      bit rel[2];
      bit eng[2];
      bit error;
      logic [11:0] word;
      logic [31:0] rdata;
      logic [31:0] value;
      cause_vec_t status_next;
      bit irq_next;
      int idx;
      last_active = 1'b0;
      if (!rst_high) begin
        reset();
        return;
      end
      if (rs_count < 2) begin
        rs_count++;
        return;
      end
      last_active = 1'b1;
      // Combinational values of the cycle.
      for (int ch = 0; ch < 2; ch++) begin
        run[ch] = seqs[ch].run();
        tp[ch] = tps[ch].pulse(run[ch], copy[ch][T_TP_PERIOD], copy[ch][T_TP_WIDTH]);
        fbf[ch] = rbs[ch].fb();
        sw_now[ch] = seqs[ch].sw;
        rel[ch] = views[ch].release_now();
        eng[ch] = views[ch].engage_now();
      end
      det_in = detections();
      det = flt.det(det_in);
      any = |det;
      for (int ch = 0; ch < 2; ch++) kill[ch] = flt.kill(ch, det_in);
      word = {req.addr[11:2], 2'b00};
      clear = req.valid && req.write && word == A_CLEAR && req.wdata == KEY && req.wstrb == 4'hF
          && eng[0] && eng[1];
      last_det = det;
      last_det_any = any;
      last_clear = clear;
      for (int ch = 0; ch < 2; ch++) begin
        last_go[ch] = rel[ch] && !kill[ch];
        prev_tp[ch] = last_tp[ch];
        last_tp[ch] = tp[ch];
        last_rel[ch] = rel[ch];
        last_kill[ch] = kill[ch];
        last_state[ch] = seqs[ch].state;
        last_pcnt[ch] = seqs[ch].pcnt;
      end
      // The response: values of this cycle.
      error = 1'b0;
      rdata = '0;
      if (req.valid) begin
        error = request_error(req, clear);
        rdata = (req.write || error) ? 32'd0 : read_value(word);
      end
      status_next = status | det;
      irq_next = |(status & irq_en);
      // The units, each from this cycle's values.
      for (int ch = 0; ch < 2; ch++) begin
        seqs[ch].step(rel[ch], kill[ch], tp[ch], copy[ch][T_PULLIN], copy[ch][T_STEP],
                      copy[ch][T_DUTY]);
        rbs[ch].step(ch == 0 ? fb_a : fb_b, sw_now[ch]);
        tps[ch].step(run[ch], fbf[ch], copy[ch][T_TP_PERIOD]);
      end
      hb.step(hb_pin);
      flt.step(det_in, clear, eng[0], eng[1]);
      for (int ch = 0; ch < 2; ch++) views[ch].step(cmd_a, cmd_b);
      // Register writes take effect at the end of the cycle.
      if (req.valid && req.write && !error) begin
        idx = timing_index(word);
        case (word)
          A_CTRL: if ((merge({31'd0, lock}, req.wdata, req.wstrb) & 32'h1) != 0) lock = 1'b1;
          A_STATUS:
          status_next = (status & ~cause_vec_t'(merge(32'd0, req.wdata, req.wstrb))) | det;
          A_IRQ_EN: irq_en = cause_vec_t'(merge(32'(irq_en), req.wdata, req.wstrb));
          default: begin
            if (idx == int'(T_HB)) begin
              value = merge(32'(hb_timeout), req.wdata, req.wstrb) & field_mask(idx);
              hb_timeout = clamp(longint'(value), cfg.lo[idx], cfg.hi[idx]);
            end else if (idx >= 0) begin
              for (int ch = 0; ch < 2; ch++) begin
                value = merge(32'(copy[ch][idx]), req.wdata, req.wstrb) & field_mask(idx);
                copy[ch][idx] = clamp(longint'(value), cfg.lo[idx], cfg.hi[idx]);
              end
            end
          end
        endcase
      end
      rsp_valid = req.valid;
      rsp_rdata = rdata;
      rsp_error = error;
      status = status_next;
      irq = irq_next;
    endfunction
  endclass

endpackage
