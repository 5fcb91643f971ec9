// Reference model of qei, written from its specification: the filter, the
// decoder and the position counter as unit models, and a cycle-accurate
// model of the whole block (registers, events, compare, velocity, bus).
package qei_tb_model_pkg;

  // Register offsets, ID and field positions (Registers page).
  localparam bit [11:0] A_CTRL = 12'h000;
  localparam bit [11:0] A_FILT = 12'h004;
  localparam bit [11:0] A_CMD = 12'h008;
  localparam bit [11:0] A_STATUS = 12'h00C;
  localparam bit [11:0] A_IRQ_EN = 12'h010;
  localparam bit [11:0] A_POS = 12'h014;
  localparam bit [11:0] A_MAX = 12'h018;
  localparam bit [11:0] A_CMP = 12'h01C;
  localparam bit [11:0] A_CMP_SHADOW = 12'h020;
  localparam bit [11:0] A_CMP_PW = 12'h024;
  localparam bit [11:0] A_IDX_POS = 12'h028;
  localparam bit [11:0] A_IDX_INFO = 12'h02C;
  localparam bit [11:0] A_UT_PERIOD = 12'h030;
  localparam bit [11:0] A_UT_POS = 12'h034;
  localparam bit [11:0] A_UT_DELTA = 12'h038;
  localparam bit [11:0] A_CAP_CTRL = 12'h03C;
  localparam bit [11:0] A_CAP = 12'h040;
  localparam bit [11:0] A_STATE = 12'h044;
  localparam bit [11:0] A_ID = 12'h048;
  localparam int unsigned NUM_REGS = 19;
  localparam bit [31:0] ID_VALUE = 32'h5145_0100;

  localparam int C_EN = 0;
  localparam int C_MODE = 1;
  localparam int C_RMODE = 4;
  localparam int C_INV_A = 6;
  localparam int C_INV_B = 7;
  localparam int C_INV_Z = 8;
  localparam int C_SWAP = 9;
  localparam int C_GATE_EN = 10;
  localparam int C_GATE_A = 11;
  localparam int C_GATE_B = 12;
  localparam int C_CMP_EN = 13;
  localparam int C_CMP_SHD = 14;
  localparam int C_UT_EN = 15;
  localparam int C_CAP_EN = 16;
  localparam bit [31:0] CTRL_MASK = 32'h0001_FFFF;
  localparam bit [31:0] FILT_MASK = 32'h0000_0FFF;
  localparam bit [31:0] STATUS_MASK = 32'h0000_03FF;
  localparam bit [31:0] CMP_PW_MASK = 32'h0000_FFFF;
  localparam bit [31:0] CAP_CTRL_MASK = 32'h0000_0F07;

  localparam bit [2:0] MODE_X4 = 3'd0;
  localparam bit [2:0] MODE_X2 = 3'd1;
  localparam bit [2:0] MODE_X1 = 3'd2;
  localparam bit [2:0] MODE_DIRCNT = 3'd3;
  localparam bit [2:0] MODE_UP = 3'd4;
  localparam bit [2:0] MODE_DOWN = 3'd5;
  localparam bit [1:0] RMODE_NEVER = 2'd0;
  localparam bit [1:0] RMODE_INDEX = 2'd1;
  localparam bit [1:0] RMODE_FIRST = 2'd2;
  localparam bit [1:0] RMODE_MAX_WRAP = 2'd3;

  localparam int S_IDX = 0;
  localparam int S_IDX_ERR = 1;
  localparam int S_PHASE_ERR = 2;
  localparam int S_OVF = 3;
  localparam int S_UNF = 4;
  localparam int S_CMP = 5;
  localparam int S_UTO = 6;
  localparam int S_CAP = 7;
  localparam int S_CAP_OVF = 8;
  localparam int S_DIR_CHG = 9;
  localparam int NUM_STATUS = 10;

  // Configuration the model is built for (the CFG struct's fields).
  typedef struct {
    bit [31:0] max_reset;
    bit [31:0] ut_period_reset;
    bit [7:0]  filt_presc_reset;
    int        filt_depth_reset;
    int        filt_depth_min;
    bit [2:0]  pin_idle;
  } model_cfg_t;

  // Bit PIN of a 3-bit pin vector as a clean 0 or 1. Verilator 5.052 can
  // hand a bit-select of a struct member to a 1-bit argument with the bits
  // above it still set (A of pin_idle 011 arrived as 3 and never compared
  // equal to 1), so the model takes its idle levels through this.
  function automatic bit pin_bit(bit [2:0] pins, int pin);
    return ((pins >> pin) & 3'b001) != 3'b000;
  endfunction

  // Byte-enable merge, written here so the model shares no code with the RTL.
  function automatic bit [31:0] merge(bit [31:0] current, bit [31:0] wdata, bit [3:0] wstrb);
    bit [31:0] mask;
    for (int idx = 0; idx < 4; idx++) mask[idx*8+:8] = {8{wstrb[idx]}};
    return (current & ~mask) | (wdata & mask);
  endfunction

  // Decoder table (Architecture, Decoder) as a function of the previous and
  // present filtered {A, B}; returns {up, down, phase error}.
  function automatic bit [2:0] decode(bit [1:0] prev_ab, bit [1:0] ab, bit [2:0] mode);
    bit a_changed;
    bit b_changed;
    bit a_new;
    bit b_new;
    bit a_rise;
    a_changed = prev_ab[1] != ab[1];
    b_changed = prev_ab[0] != ab[0];
    a_new = ab[1];
    b_new = ab[0];
    a_rise = a_changed && a_new;
    case (mode)
      MODE_X4, MODE_X2, MODE_X1: begin
        if (a_changed && b_changed) return 3'b001;
        if (a_changed) begin
          // A edge: forward when the new A differs from B (00->10, 11->01).
          if (mode == MODE_X1 && b_new) return 3'b000;
          return (a_new != b_new) ? 3'b100 : 3'b010;
        end
        if (b_changed && mode == MODE_X4) begin
          // B edge: forward when the new B equals A (10->11, 01->00).
          return (b_new == a_new) ? 3'b100 : 3'b010;
        end
        return 3'b000;
      end
      MODE_DIRCNT: return a_rise ? (b_new ? 3'b100 : 3'b010) : 3'b000;
      MODE_UP: return a_rise ? 3'b100 : 3'b000;
      MODE_DOWN: return a_rise ? 3'b010 : 3'b000;
      default: return 3'b000;
    endcase
  endfunction

  // Glitch filter of one line (Architecture, Glitch filter).
  class qei_filter_model;
    bit reset_level;
    bit out;
    bit [7:0] pre;
    bit [3:0] smp;

    function new(bit reset_level_in);
      reset_level = reset_level_in;
      reset();
    endfunction

    function void reset();
      out = reset_level;
      pre = '0;
      smp = '0;
    endfunction

    // One edge: x is the conditioned level of the cycle.
    function void step(bit x, bit [7:0] presc, bit [3:0] depth);
      if (x == out) begin
        pre = '0;
        smp = '0;
      end else if (pre >= presc) begin
        pre = '0;
        if (smp >= depth) begin
          out = x;
          smp = '0;
        end else begin
          smp = smp + 4'd1;
        end
      end else begin
        pre = pre + 8'd1;
      end
    endfunction
  endclass

  // Decoder with its registered outputs (Architecture, Decoder).
  class qei_decoder_model;
    bit [1:0] idle_ab;  // {A, B}
    bit [1:0] prev_ab;
    bit up;
    bit dn;
    bit perr;

    function new(bit [1:0] idle_ab_in);
      idle_ab = idle_ab_in;
      reset();
    endfunction

    function void reset();
      prev_ab = idle_ab;
      up = 1'b0;
      dn = 1'b0;
      perr = 1'b0;
    endfunction

    function void step(bit a, bit b, bit [2:0] mode, bit enable);
      bit [2:0] result;
      result = decode(prev_ab, {a, b}, mode);
      if (!enable) result = 3'b000;
      {up, dn, perr} = result;
      prev_ab = {a, b};
    endfunction
  endclass

  // Position counter (Architecture, Position counter).
  class qei_counter_model;
    bit [31:0] pos;
    bit dir;
    bit load_pend;
    bit [31:0] load_value;
    // Combinational values of the cycle, set by eval().
    bit [31:0] base;
    bit [31:0] through;
    bit [31:0] top;
    bit dir_next;
    bit ovf;
    bit unf;
    bit dir_chg;

    function new();
      reset();
    endfunction

    function void reset();
      pos = '0;
      dir = 1'b1;
      load_pend = 1'b0;
      load_value = '0;
    endfunction

    function void eval(bit up, bit dn, bit [1:0] rmode, bit [31:0] max);
      top  = (rmode == RMODE_NEVER) ? 32'hFFFF_FFFF : max;
      base = load_pend ? load_value : pos;
      if (up) through = (base == top) ? 32'd0 : base + 32'd1;
      else if (dn) through = (base == 32'd0) ? top : base - 32'd1;
      else through = base;
      ovf = up && base == top;
      unf = dn && base == 32'd0;
      dir_next = (up || dn) ? up : dir;
      dir_chg = (up || dn) && (up != dir);
    endfunction

    // One edge; eval() of the same inputs must come first.
    function void step(bit up, bit dn, bit idx_reset, bit load, bit [31:0] load_value_in);
      pos = (idx_reset && !load_pend) ? 32'd0 : through;
      dir = dir_next;
      load_pend = load;
      load_value = load_value_in;
    endfunction
  endclass

  // What the model saw, for the directed tests' proof that a corner was hit.
  typedef struct {
    longint unsigned counts;
    longint unsigned idx_events;
    longint unsigned idx_with_wrap;
    longint unsigned idx_resets;
    longint unsigned idx_errors;
    longint unsigned load_with_count;
    longint unsigned write_with_count;
    longint unsigned load_with_idx_reset;
    longint unsigned match_events;
    longint unsigned match_at_wrap;
    longint unsigned shadow_loads;
    longint unsigned timeouts;
    longint unsigned captures;
    longint unsigned capture_sat;
    longint unsigned captures_with_ovf;
    longint unsigned capture_at_sat;
    longint unsigned phase_errors;
    longint unsigned overflows;
    longint unsigned underflows;
    longint unsigned dir_changes;
    longint unsigned w1c_lost_to_event;
    longint unsigned arm_with_idx;
    longint unsigned bus_errors;
    longint unsigned pulses;
  } model_hits_t;

  // What one cycle did, for the top bench's covergroups; edge_step() sets
  // it (valid 0 in a cycle the block spends in reset).
  typedef struct {
    bit valid;
    bit up;
    bit dn;
    bit perr;
    // The mode and the gate of the cycle before: the decoder and the index
    // event of this cycle were decided with them.
    bit [2:0] count_mode;
    bit [2:0] event_gate;
    bit [1:0] rmode;
    bit idx_evt;
    bit idx_reset;
    bit idx_seen;
    // Filtered Z rose with the gate enabled and A/B outside its state.
    bit z_blocked;
    bit [2:0] gate;
    bit ovf;
    bit unf;
    bit match;
    bit match_after_ovf;
    bit match_after_unf;
    bit cmp_shd;
    bit cap_sat;
    bit capture;
    bit capture_ovf;
    bit capture_at_sat;
    bit capture_dchg;
    bit dir_chg;
  } cycle_cover_t;

  // The whole block, cycle by cycle. A bench calls, for each rising edge,
  // first the output functions (the values of the cycle ending there),
  // then edge() with the raw reset, pins and bus request of that cycle.
  class qei_model;
    model_cfg_t cfg;
    // Reset synchronizer: rising edges seen with rst_ni high since reset.
    int unsigned rst_edges;
    bit in_reset;

    bit [2:0] sync1;
    bit [2:0] sync2;
    qei_filter_model filt_a;
    qei_filter_model filt_b;
    qei_filter_model filt_z;
    qei_decoder_model dec;
    qei_counter_model cnt;

    // Registers.
    bit [31:0] ctrl;
    bit [31:0] filt;
    bit [31:0] status;
    bit [31:0] irq_en;
    bit [31:0] max;
    bit [31:0] cmp;
    bit [31:0] shadow;
    bit cmp_pend;
    bit [31:0] cmp_pw;
    bit [31:0] ut_period;
    bit [31:0] cap_ctrl;
    // Index.
    bit qual_prev;
    bit idx_evt;
    bit [31:0] idx_pos;
    bit [15:0] idx_count;
    bit idx_dir;
    bit idx_seen;
    // Compare.
    bit eq_prev;
    bit cmp_out;
    bit [16:0] pulse_left;
    // Unit timer.
    bit [31:0] ut_cnt;
    bit [31:0] acc;
    bit [31:0] ut_pos;
    bit [31:0] ut_delta;
    // Capture.
    bit [15:0] tmr;
    bit [6:0] cap_pre;
    bit [14:0] edges;
    bit cap_ovf_flag;
    bit cap_dchg_flag;
    bit [31:0] cap_reg;
    // Outputs.
    bit irq;
    bit rsp_valid;
    bit [31:0] rsp_rdata;
    bit rsp_error;

    // A write with wstrb 0 does nothing at all (Registers, Bus).
    bit wstrb0_is_nothing;

    model_hits_t hits;
    cycle_cover_t cov;
    // Count events of the last edge(): +1, -1 or 0, for the benches' traces.
    int last_count;
    bit last_wrap;
    bit last_ovf;
    bit last_unf;
    bit [2:0] mode_prev;
    bit [2:0] gate_prev;
    bit z_prev;

    function new(model_cfg_t cfg_in);
      cfg = cfg_in;
      filt_a = new(pin_bit(cfg.pin_idle, 0));
      filt_b = new(pin_bit(cfg.pin_idle, 1));
      filt_z = new(pin_bit(cfg.pin_idle, 2));
      dec = new({pin_bit(cfg.pin_idle, 0), pin_bit(cfg.pin_idle, 1)});
      cnt = new();
      wstrb0_is_nothing = 1'b1;
      hits = '{default: 0};
      reset();
    endfunction

    // rst_ni low: every flop at its reset value, the synchronizer emptied.
    function void reset();
      rst_edges = 0;
      in_reset = 1'b1;
      sync1 = cfg.pin_idle;
      sync2 = cfg.pin_idle;
      filt_a.reset();
      filt_b.reset();
      filt_z.reset();
      dec.reset();
      cnt.reset();
      ctrl = '0;
      filt = {20'd0, 4'(cfg.filt_depth_reset - 1), cfg.filt_presc_reset};
      status = '0;
      irq_en = '0;
      max = cfg.max_reset;
      cmp = '0;
      shadow = '0;
      cmp_pend = 1'b0;
      cmp_pw = '0;
      ut_period = cfg.ut_period_reset;
      cap_ctrl = '0;
      qual_prev = 1'b0;
      idx_evt = 1'b0;
      idx_pos = '0;
      idx_count = '0;
      idx_dir = 1'b0;
      idx_seen = 1'b0;
      eq_prev = 1'b0;
      cmp_out = 1'b0;
      pulse_left = '0;
      ut_cnt = 32'd1;
      acc = '0;
      ut_pos = '0;
      ut_delta = '0;
      tmr = '0;
      cap_pre = '0;
      edges = '0;
      cap_ovf_flag = 1'b0;
      cap_dchg_flag = 1'b0;
      cap_reg = '0;
      irq = 1'b0;
      rsp_valid = 1'b0;
      rsp_rdata = '0;
      rsp_error = 1'b0;
      last_count = 0;
      last_wrap = 1'b0;
      last_ovf = 1'b0;
      last_unf = 1'b0;
      mode_prev = '0;
      gate_prev = '0;
      z_prev = pin_bit(cfg.pin_idle, 2);
      cov = '{default: 0};
    endfunction

    function bit [2:0] mode();
      return ctrl[C_MODE+:3];
    endfunction

    function bit [1:0] rmode();
      return ctrl[C_RMODE+:2];
    endfunction

    function bit [31:0] state_reg();
      return {27'd0, cmp_pend, cnt.dir, filt_z.out, filt_b.out, filt_a.out};
    endfunction

    function bit [31:0] idx_info();
      return {14'd0, idx_seen, idx_dir, idx_count};
    endfunction

    // Is this byte address mapped; is it writable.
    static function bit mapped(bit [11:0] addr);
      return addr[11:2] < 10'(NUM_REGS);
    endfunction

    static function bit read_only(bit [11:0] addr);
      case ({
        addr[11:2], 2'b00
      })
        A_CMP, A_IDX_POS, A_IDX_INFO, A_UT_POS, A_UT_DELTA, A_CAP, A_STATE, A_ID: return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // Register value of the present cycle, as a read returns it.
    function bit [31:0] read_reg(bit [11:0] addr);
      case ({
        addr[11:2], 2'b00
      })
        A_CTRL: return ctrl;
        A_FILT: return filt;
        A_CMD: return '0;
        A_STATUS: return status;
        A_IRQ_EN: return irq_en;
        A_POS: return cnt.pos;
        A_MAX: return max;
        A_CMP: return cmp;
        A_CMP_SHADOW: return shadow;
        A_CMP_PW: return cmp_pw;
        A_IDX_POS: return idx_pos;
        A_IDX_INFO: return idx_info();
        A_UT_PERIOD: return ut_period;
        A_UT_POS: return ut_pos;
        A_UT_DELTA: return ut_delta;
        A_CAP_CTRL: return cap_ctrl;
        A_CAP: return cap_reg;
        A_STATE: return state_reg();
        A_ID: return ID_VALUE;
        default: return '0;
      endcase
    endfunction

    // One rising edge. rst_n is rst_ni at the edge (low: the block is in
    // reset, whatever else); pins are the raw {Z, B, A} sampled at it.
    function void edge_step(bit rst_n, bit [2:0] pins, bit req_valid, bit req_write,
                            bit [11:0] req_addr, bit [31:0] req_wdata, bit [3:0] req_wstrb);
      // Values of the cycle.
      bit en;
      bit [2:0] md;
      bit [1:0] rm;
      bit a_cond;
      bit b_cond;
      bit z_cond;
      bit ia;
      bit ib;
      bit af;
      bit bf;
      bit zf;
      bit up;
      bit dn;
      bit perr;
      bit idx_reset;
      bit idx_err;
      bit eq;
      bit match;
      bit cmp_en;
      bit uto;
      bit cap_en;
      bit [7:0] kmask;
      bit [15:0] mmask;
      bit tick;
      bit sat;
      bit capture;
      bit cap_ovf_evt;
      bit [31:0] events;
      // Bus decode of the cycle.
      bit acc_ok;
      bit is_write;
      bit bus_err;
      bit [31:0] merged;
      bit [31:0] rdata;
      bit [11:0] word;
      bit strobe_any;
      bit load;
      bit [31:0] load_value;
      bit shadow_write;
      bit [31:0] shadow_value;
      bit arm;
      bit [31:0] w1c;
      bit qual;

      cov.valid = 1'b0;
      if (!rst_n) begin
        reset();
        return;
      end
      if (rst_edges < 2) begin
        // The reset synchronizer releases after two edges that see rst_ni
        // high; the block stays in reset at both.
        rst_edges++;
        in_reset = 1'b1;
        return;
      end
      in_reset = 1'b0;

      en = ctrl[C_EN];
      md = mode();
      rm = rmode();
      cmp_en = ctrl[C_CMP_EN];
      cap_en = ctrl[C_CAP_EN];

      // Input path: inversion before the swap.
      ia = sync2[0] ^ ctrl[C_INV_A];
      ib = sync2[1] ^ ctrl[C_INV_B];
      a_cond = ctrl[C_SWAP] ? ib : ia;
      b_cond = ctrl[C_SWAP] ? ia : ib;
      z_cond = sync2[2] ^ ctrl[C_INV_Z];
      af = filt_a.out;
      bf = filt_b.out;
      zf = filt_z.out;

      up = dec.up;
      dn = dec.dn;
      perr = dec.perr;

      idx_reset = idx_evt && (rm == RMODE_INDEX || (rm == RMODE_FIRST && !idx_seen));
      cnt.eval(up, dn, rm, max);
      idx_err = idx_evt && idx_seen && rm != RMODE_NEVER && cnt.through != 32'd0 &&
          cnt.through != max;

      eq = cnt.pos == cmp;
      match = cmp_en && eq && !eq_prev;

      uto = ctrl[C_UT_EN] && ut_cnt >= ut_period;

      kmask = 8'((1 << cap_ctrl[2:0]) - 1);
      mmask = 16'((1 << cap_ctrl[11:8]) - 1);
      tick = (8'(cap_pre) & kmask) == kmask;
      sat = tick && tmr == 16'hFFFF;
      capture = cap_en && (up || dn) && ((16'(edges) & mmask) == mmask);
      cap_ovf_evt = cap_en && sat && !cap_ovf_flag;

      // Bus request of the cycle.
      word = {req_addr[11:2], 2'b00};
      is_write = req_valid && req_write;
      strobe_any = req_wstrb != 4'd0 || !wstrb0_is_nothing;
      bus_err = 1'b0;
      merged = '0;
      rdata = '0;
      load = 1'b0;
      load_value = '0;
      shadow_write = 1'b0;
      shadow_value = '0;
      arm = 1'b0;
      w1c = '0;
      if (req_valid) begin
        if (!mapped(req_addr)) bus_err = 1'b1;
        else if (req_write && read_only(req_addr)) bus_err = 1'b1;
        else if (req_write && word == A_CTRL) begin
          merged = merge(ctrl, req_wdata, req_wstrb);
          if (merged[C_MODE+:3] > MODE_DOWN) bus_err = 1'b1;
        end
        if (!req_write && !bus_err) rdata = read_reg(req_addr);
      end
      acc_ok = is_write && !bus_err && strobe_any;
      if (acc_ok && word == A_POS) begin
        load = 1'b1;
        load_value = merge(cnt.pos, req_wdata, req_wstrb);
      end
      if (acc_ok && word == A_CMP_SHADOW) begin
        shadow_write = 1'b1;
        shadow_value = merge(shadow, req_wdata, req_wstrb);
      end
      if (acc_ok && word == A_CMD) arm = req_wstrb[0] && req_wdata[0];
      if (acc_ok && word == A_STATUS) w1c = merge(32'd0, req_wdata, req_wstrb) & STATUS_MASK;

      // Events of the cycle.
      events = '0;
      events[S_IDX] = idx_evt;
      events[S_IDX_ERR] = idx_err;
      events[S_PHASE_ERR] = perr;
      events[S_OVF] = cnt.ovf;
      events[S_UNF] = cnt.unf;
      events[S_CMP] = match;
      events[S_UTO] = uto;
      events[S_CAP] = capture;
      events[S_CAP_OVF] = cap_ovf_evt;
      events[S_DIR_CHG] = cnt.dir_chg;

      // Cover.
      if (up || dn) hits.counts++;
      if (idx_evt) hits.idx_events++;
      if (idx_evt && (cnt.ovf || cnt.unf)) hits.idx_with_wrap++;
      if (idx_reset) hits.idx_resets++;
      if (idx_err) hits.idx_errors++;
      if (cnt.load_pend && (up || dn)) hits.load_with_count++;
      if (load && (up || dn)) hits.write_with_count++;
      if (cnt.load_pend && idx_reset) hits.load_with_idx_reset++;
      if (match) hits.match_events++;
      if (match && last_wrap) hits.match_at_wrap++;
      if (match && cmp_pend) hits.shadow_loads++;
      if (uto) hits.timeouts++;
      if (capture) hits.captures++;
      if (cap_ovf_evt) hits.capture_sat++;
      if (capture && (cap_ovf_flag || sat)) hits.captures_with_ovf++;
      if (capture && sat && !cap_ovf_flag) hits.capture_at_sat++;
      if (perr) hits.phase_errors++;
      if (cnt.ovf) hits.overflows++;
      if (cnt.unf) hits.underflows++;
      if (cnt.dir_chg) hits.dir_changes++;
      if ((w1c & events) != 0) hits.w1c_lost_to_event++;
      if (arm && idx_evt) hits.arm_with_idx++;
      if (req_valid && bus_err) hits.bus_errors++;
      if (match && cmp_en) hits.pulses++;
      cov.valid = 1'b1;
      cov.up = up;
      cov.dn = dn;
      cov.perr = perr;
      cov.count_mode = mode_prev;
      cov.event_gate = gate_prev;
      cov.rmode = rm;
      cov.idx_evt = idx_evt;
      cov.idx_reset = idx_reset;
      cov.idx_seen = idx_seen;
      cov.gate = ctrl[C_GATE_EN+:3];
      cov.z_blocked = zf && !z_prev && ctrl[C_GATE_EN] &&
          !(af == ctrl[C_GATE_A] && bf == ctrl[C_GATE_B]);
      cov.ovf = cnt.ovf;
      cov.unf = cnt.unf;
      cov.match = match;
      cov.match_after_ovf = match && last_ovf;
      cov.match_after_unf = match && last_unf;
      cov.cmp_shd = ctrl[C_CMP_SHD];
      cov.cap_sat = cap_ovf_evt;
      cov.capture = capture;
      cov.capture_ovf = capture && (cap_ovf_flag || sat);
      cov.capture_at_sat = capture && sat && !cap_ovf_flag;
      cov.capture_dchg = capture && (cap_dchg_flag || cnt.dir_chg);
      cov.dir_chg = cnt.dir_chg;
      last_count = up ? 1 : (dn ? -1 : 0);
      last_wrap = cnt.ovf || cnt.unf;
      last_ovf = cnt.ovf;
      last_unf = cnt.unf;
      mode_prev = md;
      gate_prev = ctrl[C_GATE_EN+:3];
      z_prev = zf;

      // ---- the edge: every register takes its next value ----
      irq = (status & irq_en) != 0;
      rsp_valid = req_valid;
      rsp_rdata = rdata;
      rsp_error = bus_err;

      // Capture (before the counter moves dir; it uses this cycle's events).
      if (!cap_en) begin
        tmr = '0;
        cap_pre = '0;
        edges = '0;
        cap_ovf_flag = 1'b0;
        cap_dchg_flag = 1'b0;
      end else if (capture) begin
        cap_reg = {
          14'd0,
          cap_dchg_flag || cnt.dir_chg,
          cap_ovf_flag || sat,
          (tick && !sat) ? tmr + 16'd1 : tmr
        };
        tmr = '0;
        cap_pre = '0;
        edges = '0;
        cap_ovf_flag = 1'b0;
        cap_dchg_flag = 1'b0;
      end else begin
        if (tick) begin
          cap_pre = '0;
          if (!sat) tmr = tmr + 16'd1;
          cap_ovf_flag = cap_ovf_flag || sat;
        end else begin
          cap_pre = cap_pre + 7'd1;
        end
        if (up || dn) edges = edges + 15'd1;
        cap_dchg_flag = cap_dchg_flag || cnt.dir_chg;
      end

      // Unit timer.
      if (!ctrl[C_UT_EN]) begin
        ut_cnt = 32'd1;
        acc = '0;
      end else if (!uto) begin
        ut_cnt = ut_cnt + 32'd1;
        acc = acc + 32'(last_count);
      end else begin
        ut_pos = cnt.pos;
        ut_delta = acc;
        ut_cnt = 32'd1;
        acc = 32'(last_count);
      end

      // Compare.
      begin
        bit [31:0] cmp_next;
        bit pend_next;
        cmp_next  = cmp;
        pend_next = cmp_pend;
        if (match && cmp_pend) begin
          cmp_next  = shadow;
          pend_next = 1'b0;
        end
        if (shadow_write) begin
          shadow = shadow_value;
          if (!ctrl[C_CMP_SHD]) begin
            cmp_next  = shadow_value;
            pend_next = 1'b0;
          end else begin
            pend_next = 1'b1;
          end
        end
        cmp = cmp_next;
        cmp_pend = pend_next;
        eq_prev = cmp_en && eq;
        if (!cmp_en) begin
          cmp_out = 1'b0;
          pulse_left = '0;
        end else if (match) begin
          cmp_out = 1'b1;
          pulse_left = {1'b0, cmp_pw[15:0]};
        end else if (pulse_left != 0) begin
          cmp_out = 1'b1;
          pulse_left = pulse_left - 17'd1;
        end else begin
          cmp_out = 1'b0;
        end
      end

      // Index.
      if (idx_evt) begin
        idx_pos   = cnt.through;
        idx_dir   = cnt.dir_next;
        idx_count = idx_count + 16'd1;
        idx_seen  = 1'b1;
      end
      if (arm) begin
        idx_count = '0;
        idx_seen  = 1'b0;
      end
      qual = zf && (!ctrl[C_GATE_EN] || (af == ctrl[C_GATE_A] && bf == ctrl[C_GATE_B]));
      idx_evt = en && qual && !qual_prev;
      qual_prev = qual;

      // Counter, decoder, filters, synchronizer.
      cnt.step(up, dn, idx_reset, load, load_value);
      dec.step(af, bf, md, en);
      filt_a.step(a_cond, filt[7:0], filt[11:8]);
      filt_b.step(b_cond, filt[7:0], filt[11:8]);
      filt_z.step(z_cond, filt[7:0], filt[11:8]);
      sync2  = sync1;
      sync1  = pins;

      // Status: events win over a W1C of the same cycle.
      status = ((status & ~w1c) | events) & STATUS_MASK;

      // Register writes.
      if (acc_ok) begin
        case (word)
          A_CTRL: ctrl = merged & CTRL_MASK;
          A_FILT: begin
            bit [31:0] value;
            value = merge(filt, req_wdata, req_wstrb) & FILT_MASK;
            if (int'(value[11:8]) < cfg.filt_depth_min - 1)
              value[11:8] = 4'(cfg.filt_depth_min - 1);
            filt = value;
          end
          A_IRQ_EN: irq_en = merge(irq_en, req_wdata, req_wstrb) & STATUS_MASK;
          A_MAX: max = merge(max, req_wdata, req_wstrb);
          A_CMP_PW: cmp_pw = merge(cmp_pw, req_wdata, req_wstrb) & CMP_PW_MASK;
          A_UT_PERIOD: ut_period = merge(ut_period, req_wdata, req_wstrb);
          A_CAP_CTRL: cap_ctrl = merge(cap_ctrl, req_wdata, req_wstrb) & CAP_CTRL_MASK;
          default: ;
        endcase
      end
    endfunction
  endclass

endpackage
