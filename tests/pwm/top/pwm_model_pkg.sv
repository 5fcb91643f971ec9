// Cycle models of the pwm block, written from its specification alone: the
// time base, the dead band, the interlock, and the whole block with its
// registers. Each class holds the registers of its unit; eval() forms the
// values of the current cycle, step() makes the edge that ends it.
package pwm_model_pkg;

  typedef logic [15:0] cnt_t;
  typedef logic [9:0] dead_t;

  localparam bit UP = 1'b0;
  localparam bit DOWN = 1'b1;

  // -------------------------------------------------------------------------
  // Time base: prescaler, counter, direction, entry, period shadow, sync.
  // -------------------------------------------------------------------------
  typedef struct {
    bit         en;
    bit         updown;     // CTRL.MODE: 0 up, 1 up-down
    bit         lock;
    bit         prd_imm;
    bit         phsen;
    bit         phsdir;
    logic [1:0] synco_sel;  // 0 none, 1 sync event, 2 zero, 3 compare B of channel 0
    logic [7:0] prescale;
    cnt_t       phase;
    bit         prd_we;
    cnt_t       prd_wdata;
    bit         sync_pin;   // sync_i as sampled at the edge
    bit         swsync;     // a CMD.SWSYNC write in this cycle
    bit         cmpb0;      // compare B event of channel 0 in this cycle
  } tb_in_t;

  class timebase_model;
    logic [7:0] presc;
    cnt_t cnt;
    bit dir;
    bit entry;
    cnt_t prd;
    cnt_t shadow;
    bit sync_s1, sync_s2, sync_prev;
    bit swsync_q;  // a software sync written in the cycle before
    bit sync_o;
    // Values of the current cycle (eval).
    bit sync_evt, zero, period;

    function new();
      reset();
    endfunction

    function void reset();
      presc = '0;
      cnt = '0;
      dir = UP;
      entry = 1'b0;
      prd = '0;
      shadow = '0;
      sync_s1 = 1'b0;
      sync_s2 = 1'b0;
      sync_prev = 1'b0;
      swsync_q = 1'b0;
      sync_o = 1'b0;
      sync_evt = 1'b0;
      zero = 1'b0;
      period = 1'b0;
    endfunction

    function void eval(tb_in_t in);
      sync_evt = (sync_s2 && !sync_prev) || swsync_q;
      zero = entry && cnt == 0;
      period = entry && cnt == prd;
    endfunction

    // eval(in) must have run in this cycle.
    function void step(tb_in_t in);
      bit tick, load;
      cnt_t value;
      cnt_t shadow_next;
      cnt_t prd_next;
      tick = in.en && presc >= in.prescale;
      load = in.phsen && sync_evt;
      shadow_next = in.prd_wdata;
      if (!in.prd_we) shadow_next = shadow;
      if (in.prd_imm && !in.lock) prd_next = shadow_next;
      else if (!in.prd_imm && !in.lock && zero) prd_next = shadow;
      else prd_next = prd;
      sync_o = (in.synco_sel == 2'd1 && sync_evt) || (in.synco_sel == 2'd2 && zero)
          || (in.synco_sel == 2'd3 && in.cmpb0);
      // Counter and direction read the active period of this cycle.
      if (load) begin
        value = in.phase;
        if (!in.updown) dir = UP;
        else if (value == 0) dir = UP;
        else if (value >= prd) dir = DOWN;
        else dir = in.phsdir;
        cnt = value;
      end else if (tick) begin
        if (!in.updown) begin
          value = (cnt >= prd) ? 16'd0 : cnt + 16'd1;
          dir   = UP;
        end else begin
          if (prd == 0) value = 16'd0;
          else if (cnt == 0) value = 16'd1;
          else if (cnt >= prd) value = cnt - 16'd1;
          else if (dir == DOWN) value = cnt - 16'd1;
          else value = cnt + 16'd1;
          if (value == 0) dir = UP;
          else if (value >= prd) dir = DOWN;
          else if (value < cnt) dir = DOWN;
          else dir = UP;
        end
        cnt = value;
      end
      prd = prd_next;
      presc = (!in.en || tick || load) ? 8'd0 : presc + 8'd1;
      entry = tick || load;
      shadow = shadow_next;
      sync_prev = sync_s2;
      sync_s2 = sync_s1;
      sync_s1 = in.sync_pin;
      swsync_q = in.swsync;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Dead band: one rising-edge delay per side, and a channel's selection.
  // -------------------------------------------------------------------------
  class delay_side_model;
    bit db;
    dead_t dcnt;

    function new();
      reset();
    endfunction

    function void reset();
      db   = 1'b0;
      dcnt = '0;
    endfunction

    function void step(bit cmd, dead_t delay);
      bit done;
      done = db || dcnt >= delay;
      db   = cmd && done;
      if (!cmd) dcnt = '0;
      else if (!done) dcnt = dcnt + dead_t'(1);
    endfunction
  endclass

  class deadband_model;
    delay_side_model side_hi = new();
    delay_side_model side_lo = new();

    function void reset();
      side_hi.reset();
      side_lo.reset();
    endfunction

    function bit db_hi();
      return side_hi.db;
    endfunction

    function bit db_lo();
      return side_lo.db;
    endfunction

    function void step(bit aq_a, bit aq_b, bit dual, bit inv, bit src, dead_t red, dead_t fed);
      bit source;
      source = src ? aq_b : aq_a;
      if (dual) begin
        side_hi.step(aq_a, red);
        side_lo.step(aq_b, fed);
      end else if (!inv) begin
        side_hi.step(source, red);
        side_lo.step(!source, fed);
      end else begin
        side_hi.step(!source, fed);
        side_lo.step(source, red);
      end
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Interlock: output registers, off-time counters, suppression.
  // -------------------------------------------------------------------------
  class interlock_model;
    int unsigned min_dead;
    bit hi, lo;
    int unsigned hi_gap, lo_gap;
    // Values of the current cycle (eval).
    bit hi_next, lo_next, suppress;

    function new(int unsigned min_dead_in);
      min_dead = min_dead_in;
      reset();
    endfunction

    function void reset();
      hi = 1'b0;
      lo = 1'b0;
      hi_gap = 0;
      lo_gap = 0;
      hi_next = 1'b0;
      lo_next = 1'b0;
      suppress = 1'b0;
    endfunction

    function void eval(bit req_hi, bit req_lo);
      bit hi_ok, lo_ok;
      hi_ok = !lo && lo_gap >= min_dead;
      lo_ok = !hi && hi_gap >= min_dead;
      hi_next = req_hi && hi_ok && !(req_lo && lo_ok);
      lo_next = req_lo && lo_ok && !(req_hi && hi_ok);
      suppress = (req_hi && !hi_next) || (req_lo && !lo_next);
    endfunction

    // eval() must have run in this cycle.
    function void step();
      hi_gap = hi_next ? 0 : (hi_gap + 1 < min_dead ? hi_gap + 1 : min_dead);
      lo_gap = lo_next ? 0 : (lo_gap + 1 < min_dead ? lo_gap + 1 : min_dead);
      hi = hi_next;
      lo = lo_next;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // The whole block: registers, time base, compares, action qualifiers, dead
  // band, output select, interlock, trip zones, SOC events, status and bus.
  // edge() is the rising edge that ends the current cycle; the outputs are
  // the register values of the current cycle.
  // -------------------------------------------------------------------------
  localparam int unsigned MAX_CH = 8;
  localparam int unsigned MAX_TRIP = 8;

  class block_model;
    // Configuration (CFG).
    int unsigned num_ch, num_trip, min_dead;
    logic [7:0] cfg_ost_en, cfg_cbc_en, cfg_async_en;

    // Reset synchronizer: the block runs once both stages show 1.
    bit [1:0] rst_chain;

    // Configuration and status registers.
    logic [31:0] ctrl, phase, irq_en, tz_sel, tz_filt, status;
    logic [31:0] soc_reg[2];
    logic [31:0] ch_ctrl[MAX_CH], aq_a_reg[MAX_CH], aq_b_reg[MAX_CH], db_delay[MAX_CH];
    cnt_t cmpa_shadow[MAX_CH], cmpb_shadow[MAX_CH], cmpa_act[MAX_CH], cmpb_act[MAX_CH];

    // Units.
    timebase_model tb;
    bit aq_a[MAX_CH], aq_b[MAX_CH];
    deadband_model db[MAX_CH];
    interlock_model ilk[MAX_CH];
    bit trip_s1[MAX_TRIP], trip_s2[MAX_TRIP];
    int unsigned trip_run[MAX_TRIP];
    bit ost, cbc;
    int unsigned soc_count[2];
    bit soc[2];
    bit irq;
    bit rsp_valid;
    logic [31:0] rsp_rdata;
    bit rsp_error;

    // Values of the last cycle evaluated, for the bench's coverage.
    bit last_zero, last_period, last_trip, last_suppress[MAX_CH];
    bit last_cau[MAX_CH], last_cad[MAX_CH], last_cbu[MAX_CH], last_cbd[MAX_CH];
    bit last_hit_any, last_cbc_release;
    logic [MAX_TRIP-1:0] last_hit_vec;
    bit last_frc_ost, last_frc_cbc, last_ost_release;
    bit last_soc_match[2];
    // The action-qualifier event that decided each output in the last
    // cycle (0 zero, 1 period, 2 CAU, 3 CAD, 4 CBU, 5 CBD; -1 none) and its
    // action code.
    int last_aq_evt_a[MAX_CH], last_aq_evt_b[MAX_CH];
    logic [1:0] last_aq_act_a[MAX_CH], last_aq_act_b[MAX_CH];

    function new(int unsigned num_ch_in, int unsigned num_trip_in, int unsigned min_dead_in,
                 logic [7:0] ost_en, logic [7:0] cbc_en, logic [7:0] async_en);
      num_ch = num_ch_in;
      num_trip = num_trip_in;
      min_dead = min_dead_in;
      cfg_ost_en = ost_en;
      cfg_cbc_en = cbc_en;
      cfg_async_en = async_en;
      tb = new();
      for (int ch = 0; ch < MAX_CH; ch++) begin
        db[ch]  = new();
        ilk[ch] = new(min_dead);
      end
      reset();
    endfunction

    function logic [7:0] trip_mask();
      return 8'((1 << num_trip) - 1);
    endfunction

    function logic [31:0] status_mask();
      return 32'h3F | (32'((1 << num_ch) - 1) << 8) | (32'(trip_mask()) << 16);
    endfunction

    function logic [31:0] tz_sel_mask();
      return {8'h00, trip_mask(), trip_mask(), trip_mask()};
    endfunction

    // The raw reset: every register to its reset value, at once.
    function void reset();
      rst_chain = 2'b00;
      ctrl = '0;
      phase = '0;
      irq_en = '0;
      tz_sel = {8'h00, cfg_async_en, cfg_cbc_en, cfg_ost_en} & tz_sel_mask();
      tz_filt = '0;
      status = '0;
      soc_reg[0] = '0;
      soc_reg[1] = '0;
      tb.reset();
      for (int ch = 0; ch < MAX_CH; ch++) begin
        ch_ctrl[ch] = '0;
        aq_a_reg[ch] = '0;
        aq_b_reg[ch] = '0;
        db_delay[ch] = {6'd0, 10'(min_dead), 6'd0, 10'(min_dead)};
        cmpa_shadow[ch] = '0;
        cmpb_shadow[ch] = '0;
        cmpa_act[ch] = '0;
        cmpb_act[ch] = '0;
        aq_a[ch] = 1'b0;
        aq_b[ch] = 1'b0;
        db[ch].reset();
        ilk[ch].reset();
        last_suppress[ch] = 1'b0;
        {last_cau[ch], last_cad[ch], last_cbu[ch], last_cbd[ch]} = '0;
        last_aq_evt_a[ch] = -1;
        last_aq_evt_b[ch] = -1;
        last_aq_act_a[ch] = 2'd0;
        last_aq_act_b[ch] = 2'd0;
      end
      for (int idx = 0; idx < MAX_TRIP; idx++) begin
        trip_s1[idx]  = 1'b0;
        trip_s2[idx]  = 1'b0;
        trip_run[idx] = 0;
      end
      ost = 1'b0;
      cbc = 1'b0;
      soc_count[0] = 0;
      soc_count[1] = 0;
      soc[0] = 1'b0;
      soc[1] = 1'b0;
      irq = 1'b0;
      rsp_valid = 1'b0;
      rsp_rdata = '0;
      rsp_error = 1'b0;
      {last_zero, last_period, last_trip, last_hit_any, last_cbc_release} = '0;
      last_hit_vec = '0;
      {last_frc_ost, last_frc_cbc, last_ost_release} = '0;
      last_soc_match[0] = 1'b0;
      last_soc_match[1] = 1'b0;
    endfunction

    function bit running();
      return rst_chain[1];
    endfunction

    // Pins in the current cycle, with the trip pins as they are now.
    function bit pin_hi(int ch, logic [MAX_TRIP-1:0] trip_pins);
      return ilk[ch].hi && !async_trip(trip_pins);
    endfunction

    function bit pin_lo(int ch, logic [MAX_TRIP-1:0] trip_pins);
      return ilk[ch].lo && !async_trip(trip_pins);
    endfunction

    function bit async_trip(logic [MAX_TRIP-1:0] trip_pins);
      return |(trip_pins & tz_sel[23:16] & trip_mask());
    endfunction

    // Address decode: mapped, read-only, and the register it names.
    function void decode(logic [11:0] addr, output bit mapped, output bit read_only,
                         output bit is_channel, output int ch, output logic [11:0] offset);
      logic [11:0] word;
      word = addr & 12'hFFC;
      is_channel = 1'b0;
      ch = 0;
      offset = word;
      read_only = 1'b0;
      if (word <= 12'h034) begin
        mapped = 1'b1;
        read_only = word == 12'h000 || word == 12'h010 || word == 12'h014 || word == 12'h02C;
      end else if (word >= 12'h100 && word < 12'h200) begin
        is_channel = 1'b1;
        ch = int'(word[7:5]);
        offset = word & 12'h01C;
        mapped = ch < int'(num_ch);
        read_only = offset == 12'h018 || offset == 12'h01C;
      end else begin
        mapped = 1'b0;
      end
    endfunction

    function logic [31:0] read_value(bit is_channel, int ch, logic [11:0] offset,
                                     logic [MAX_TRIP-1:0] s_vec, logic [MAX_TRIP-1:0] hit_vec,
                                     bit trip);
      if (is_channel) begin
        case (offset)
          12'h000: return 32'(cmpa_shadow[ch]);
          12'h004: return 32'(cmpb_shadow[ch]);
          12'h008: return ch_ctrl[ch];
          12'h00C: return aq_a_reg[ch];
          12'h010: return aq_b_reg[ch];
          12'h014: return db_delay[ch];
          12'h018: return {cmpb_act[ch], cmpa_act[ch]};
          default:
          return 32'({ilk[ch].lo, ilk[ch].hi, db[ch].db_lo(), db[ch].db_hi(), aq_b[ch], aq_a[ch]});
        endcase
      end
      case (offset)
        12'h000: return {16'h5057, 4'(num_trip), 4'(num_ch), 8'h01};
        12'h004: return ctrl;
        12'h008: return 32'(tb.shadow);
        12'h00C: return phase;
        12'h010: return {15'd0, tb.dir, tb.cnt};
        12'h014: return 32'(tb.prd);
        12'h018: return '0;
        12'h01C: return status | (32'(ost) << 2);
        12'h020: return irq_en;
        12'h024: return tz_sel;
        12'h028: return tz_filt;
        12'h02C: return {8'd0, hit_vec & trip_mask(), s_vec & trip_mask(), 5'd0, trip, cbc, ost};
        12'h030: return soc_reg[0];
        default: return soc_reg[1];
      endcase
    endfunction

    static function logic [31:0] merge(logic [31:0] current, logic [31:0] wdata, logic [3:0] wstrb);
      logic [31:0] merged;
      merged = current;
      for (int byte_idx = 0; byte_idx < 4; byte_idx++) begin
        if (wstrb[byte_idx]) merged[byte_idx*8+:8] = wdata[byte_idx*8+:8];
      end
      return merged;
    endfunction

    static function logic [31:0] strobe_mask(logic [3:0] wstrb);
      return {{8{wstrb[3]}}, {8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};
    endfunction

    // Trip action of one side: off, on, hold (its own output register).
    static function bit trip_action(logic [1:0] code, bit own);
      case (code)
        2'd1: return 1'b1;
        2'd2: return own;
        default: return 1'b0;
      endcase
    endfunction

    // Action qualifier: the highest-priority event present with an action
    // (0 zero, 1 period, 2 CAU, 3 CAD, 4 CBU, 5 CBD), or -1.
    static function int aq_winner(logic [11:0] actions, bit zero, bit period, bit cau, bit cad,
                                  bit cbu, bit cbd);
      bit [5:0] present;
      present = {cbd, cbu, cad, cau, period, zero};
      for (int evt_idx = 5; evt_idx >= 0; evt_idx--) begin
        if (present[evt_idx] && actions[evt_idx*2+:2] != 2'd0) return evt_idx;
      end
      return -1;
    endfunction

    static function bit aq_next(bit current, logic [11:0] actions, bit zero, bit period, bit cau,
                                bit cad, bit cbu, bit cbd);
      int winner;
      logic [1:0] action;
      winner = aq_winner(actions, zero, period, cau, cad, cbu, cbd);
      action = (winner < 0) ? 2'd0 : actions[winner*2+:2];
      case (action)
        2'd1: return 1'b0;
        2'd2: return 1'b1;
        2'd3: return !current;
        default: return current;
      endcase
    endfunction

    // One compare's active register after the edge.
    static function cnt_t act_next(cnt_t act, cnt_t shadow, cnt_t shadow_next, logic [1:0] mode,
                                   bit lock, bit zero, bit period);
      if (lock) return act;
      if (mode == 2'd3) return shadow_next;
      if ((mode == 2'd0 || mode == 2'd2) && zero) return shadow;
      if ((mode == 2'd1 || mode == 2'd2) && period) return shadow;
      return act;
    endfunction

    // The rising edge that ends the current cycle, with the inputs the block
    // sampled there.
    function void edge_step(cmn_pkg::reg_req_t req, logic [MAX_TRIP-1:0] trip_pins, bit sync_pin,
                            bit rst_n);
      bit mapped, read_only, is_channel, bad, do_write, do_read;
      int ch;
      logic [11:0] offset;
      logic [31:0] wmask, pulses, clear_bits, set_bits, rdata;
      logic [MAX_TRIP-1:0] s_vec, hit_vec;
      bit ost_hit, cbc_hit, trip, frc_ost, frc_cbc, clr_ost, soc_write[2];
      bit cau[MAX_CH], cad[MAX_CH], cbu[MAX_CH], cbd[MAX_CH];
      bit req_hi[MAX_CH], req_lo[MAX_CH];
      bit soc_match[2], soc_next[2];
      tb_in_t tin;
      logic [7:0] filter;

      if (!rst_n) begin
        reset();
        return;
      end
      if (!running()) begin
        // Still in reset inside the block; the synchronizer shifts.
        rst_chain = {rst_chain[0], 1'b1};
        return;
      end

      // 1. Bus decode.
      decode(req.addr, mapped, read_only, is_channel, ch, offset);
      bad = req.valid && (!mapped || (req.write && read_only));
      do_write = req.valid && req.write && !bad;
      do_read = req.valid && !req.write && !bad;
      wmask = strobe_mask(req.wstrb);
      pulses = (do_write && !is_channel && offset == 12'h018) ? (req.wdata & wmask) : '0;
      clear_bits = (do_write && !is_channel && offset == 12'h01C) ? (req.wdata & wmask) : '0;
      frc_ost = pulses[1];
      frc_cbc = pulses[2];
      clr_ost = clear_bits[2];
      soc_write[0] = do_write && !is_channel && offset == 12'h030;
      soc_write[1] = do_write && !is_channel && offset == 12'h034;

      // 2.-3. Time base and compare events of this cycle.
      tin.en = ctrl[0];
      tin.updown = ctrl[1];
      tin.lock = ctrl[2];
      tin.prd_imm = ctrl[3];
      tin.phsen = ctrl[4];
      tin.phsdir = ctrl[5];
      tin.synco_sel = ctrl[9:8];
      tin.prescale = ctrl[23:16];
      tin.phase = phase[15:0];
      tin.prd_we = do_write && !is_channel && offset == 12'h008;
      tin.prd_wdata = 16'(merge(32'(tb.shadow), req.wdata, req.wstrb));
      tin.sync_pin = sync_pin;
      tin.swsync = pulses[0];
      for (int idx = 0; idx < int'(num_ch); idx++) begin
        cau[idx] = tb.entry && tb.cnt == cmpa_act[idx] && tb.dir == UP;
        cad[idx] = tb.entry && tb.cnt == cmpa_act[idx] && tb.dir == DOWN;
        cbu[idx] = tb.entry && tb.cnt == cmpb_act[idx] && tb.dir == UP;
        cbd[idx] = tb.entry && tb.cnt == cmpb_act[idx] && tb.dir == DOWN;
      end
      tin.cmpb0 = cbu[0] || cbd[0];
      tb.eval(tin);

      // 4. Trip zones.
      filter = tz_filt[7:0];
      for (int idx = 0; idx < MAX_TRIP; idx++) begin
        s_vec[idx]   = idx < int'(num_trip) && trip_s2[idx];
        hit_vec[idx] = s_vec[idx] && trip_run[idx] >= filter;
      end
      ost_hit = |(hit_vec & tz_sel[7:0]);
      cbc_hit = |(hit_vec & tz_sel[15:8]);
      trip = ost || cbc || ost_hit || cbc_hit;

      // 5. Output select and interlock.
      for (int idx = 0; idx < int'(num_ch); idx++) begin
        if (!ctrl[6]) begin
          req_hi[idx] = 1'b0;
          req_lo[idx] = 1'b0;
        end else if (trip) begin
          req_hi[idx] = trip_action(ch_ctrl[idx][9:8], ilk[idx].hi);
          req_lo[idx] = trip_action(ch_ctrl[idx][11:10], ilk[idx].lo);
        end else begin
          req_hi[idx] = db[idx].db_hi();
          req_lo[idx] = db[idx].db_lo();
        end
        ilk[idx].eval(req_hi[idx], req_lo[idx]);
      end

      // SOC matches.
      for (int idx = 0; idx < 2; idx++) begin
        logic [1:0] dir_sel;
        dir_sel = soc_reg[idx][17:16];
        soc_match[idx] = tb.entry && tb.cnt == soc_reg[idx][15:0]
            && (dir_sel == 2'd3 || (dir_sel == 2'd1 && tb.dir == UP)
                || (dir_sel == 2'd2 && tb.dir == DOWN));
        soc_next[idx] = soc_match[idx] && soc_count[idx] >= int'(soc_reg[idx][23:20]);
      end

      // Read data and bus response of this request.
      rdata = do_read ? read_value(is_channel, ch, offset, s_vec, hit_vec, trip) : '0;

      // Coverage view of this cycle.
      last_zero = tb.zero;
      last_period = tb.period;
      last_trip = trip;
      last_hit_any = |hit_vec;
      last_cbc_release = cbc && tb.zero && !cbc_hit && !frc_cbc;
      last_hit_vec = hit_vec;
      last_frc_ost = frc_ost;
      last_frc_cbc = frc_cbc;
      last_ost_release = ost && clr_ost && !ost_hit && !frc_ost;
      last_soc_match[0] = soc_match[0];
      last_soc_match[1] = soc_match[1];
      for (int idx = 0; idx < int'(num_ch); idx++) begin
        last_aq_evt_a[idx] = aq_winner(aq_a_reg[idx][11:0], tb.zero, tb.period, cau[idx], cad[idx],
                                       cbu[idx], cbd[idx]);
        last_aq_evt_b[idx] = aq_winner(aq_b_reg[idx][11:0], tb.zero, tb.period, cau[idx], cad[idx],
                                       cbu[idx], cbd[idx]);
        last_aq_act_a[idx] = (last_aq_evt_a[idx] < 0) ? 2'd0 : aq_a_reg[idx][last_aq_evt_a[idx]*2+:2];
        last_aq_act_b[idx] = (last_aq_evt_b[idx] < 0) ? 2'd0 : aq_b_reg[idx][last_aq_evt_b[idx]*2+:2];
        last_suppress[idx] = ilk[idx].suppress;
        last_cau[idx] = cau[idx];
        last_cad[idx] = cad[idx];
        last_cbu[idx] = cbu[idx];
        last_cbd[idx] = cbd[idx];
      end

      // Status set bits of this cycle; the interrupt from this cycle's status.
      set_bits = '0;
      set_bits[0] = tb.zero;
      set_bits[1] = tb.period;
      set_bits[3] = cbc_hit || frc_cbc;
      set_bits[4] = soc_next[0];
      set_bits[5] = soc_next[1];
      for (int idx = 0; idx < int'(num_ch); idx++) set_bits[8+idx] = ilk[idx].suppress;
      for (int idx = 0; idx < int'(num_trip); idx++) set_bits[16+idx] = hit_vec[idx];

      // ---- The edge: every register at once. ----
      irq = |((status | (32'(ost) << 2)) & irq_en);
      rsp_valid = req.valid;
      rsp_rdata = rdata;
      rsp_error = bad;
      status = ((status & ~clear_bits) | set_bits) & status_mask() & ~32'h4;

      for (int idx = 0; idx < int'(num_ch); idx++) begin
        cnt_t a_next_shadow, b_next_shadow;
        bit wr_a, wr_b;
        logic [1:0] loada, loadb;
        wr_a = do_write && is_channel && ch == idx && offset == 12'h000;
        wr_b = do_write && is_channel && ch == idx && offset == 12'h004;
        a_next_shadow = wr_a ? 16'(merge(32'(cmpa_shadow[idx]), req.wdata, req.wstrb)) :
            cmpa_shadow[idx];
        b_next_shadow = wr_b ? 16'(merge(32'(cmpb_shadow[idx]), req.wdata, req.wstrb)) :
            cmpb_shadow[idx];
        loada = ch_ctrl[idx][1:0];
        loadb = ch_ctrl[idx][3:2];
        cmpa_act[idx] = act_next(cmpa_act[idx], cmpa_shadow[idx], a_next_shadow, loada, ctrl[2],
                                 tb.zero, tb.period);
        cmpb_act[idx] = act_next(cmpb_act[idx], cmpb_shadow[idx], b_next_shadow, loadb, ctrl[2],
                                 tb.zero, tb.period);
        cmpa_shadow[idx] = a_next_shadow;
        cmpb_shadow[idx] = b_next_shadow;
        db[idx].step(aq_a[idx], aq_b[idx], ch_ctrl[idx][4], ch_ctrl[idx][5], ch_ctrl[idx][6],
                     db_delay[idx][9:0], db_delay[idx][25:16]);
        aq_a[idx] = aq_next(
            aq_a[idx],
            aq_a_reg[idx][11:0],
            tb.zero,
            tb.period,
            cau[idx],
            cad[idx],
            cbu[idx],
            cbd[idx]
        );
        aq_b[idx] = aq_next(
            aq_b[idx],
            aq_b_reg[idx][11:0],
            tb.zero,
            tb.period,
            cau[idx],
            cad[idx],
            cbu[idx],
            cbd[idx]
        );
        ilk[idx].step();
      end

      for (int idx = 0; idx < MAX_TRIP; idx++) begin
        trip_run[idx] = !s_vec[idx] ? 0 : (trip_run[idx] < 255 ? trip_run[idx] + 1 : 255);
        trip_s2[idx]  = trip_s1[idx];
        trip_s1[idx]  = idx < int'(num_trip) && trip_pins[idx];
      end
      ost = ost_hit || frc_ost || (ost && !clr_ost);
      cbc = cbc_hit || frc_cbc || (cbc && !tb.zero);

      for (int idx = 0; idx < 2; idx++) begin
        if (soc_write[idx]) soc_count[idx] = 0;
        else if (soc_match[idx] && soc_count[idx] >= int'(soc_reg[idx][23:20])) soc_count[idx] = 0;
        else if (soc_match[idx]) soc_count[idx]++;
        soc[idx] = soc_next[idx];
      end

      tb.step(tin);

      // Register writes (after every reader of the old values above).
      if (do_write && !is_channel) begin
        case (offset)
          12'h004: ctrl = merge(ctrl, req.wdata, req.wstrb) & 32'h00FF_037F;
          12'h00C: phase = merge(phase, req.wdata, req.wstrb) & 32'h0000_FFFF;
          12'h020: irq_en = merge(irq_en, req.wdata, req.wstrb) & status_mask();
          12'h024: tz_sel = merge(tz_sel, req.wdata, req.wstrb) & tz_sel_mask();
          12'h028: tz_filt = merge(tz_filt, req.wdata, req.wstrb) & 32'h0000_00FF;
          12'h030: soc_reg[0] = merge(soc_reg[0], req.wdata, req.wstrb) & 32'h00F3_FFFF;
          12'h034: soc_reg[1] = merge(soc_reg[1], req.wdata, req.wstrb) & 32'h00F3_FFFF;
          default: ;
        endcase
      end else if (do_write && is_channel) begin
        case (offset)
          12'h008: ch_ctrl[ch] = merge(ch_ctrl[ch], req.wdata, req.wstrb) & 32'h0000_0F7F;
          12'h00C: aq_a_reg[ch] = merge(aq_a_reg[ch], req.wdata, req.wstrb) & 32'h0000_0FFF;
          12'h010: aq_b_reg[ch] = merge(aq_b_reg[ch], req.wdata, req.wstrb) & 32'h0000_0FFF;
          12'h014: begin
            logic [31:0] merged;
            logic [9:0] red, fed;
            merged = merge(db_delay[ch], req.wdata, req.wstrb) & 32'h03FF_03FF;
            red = merged[9:0];
            fed = merged[25:16];
            if (red < 10'(min_dead)) red = 10'(min_dead);
            if (fed < 10'(min_dead)) fed = 10'(min_dead);
            db_delay[ch] = {6'd0, fed, 6'd0, red};
          end
          default: ;
        endcase
      end
    endfunction
  endclass

endpackage
