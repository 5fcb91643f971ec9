// Cycle models of snslink, written from its specification (Architecture,
// Registers): the timing generator, the sampler, the transmit shifter, the
// check, and the whole block with its registers. Each class holds the
// registers of its unit; eval() forms the values of the current cycle from
// them and the inputs, step() makes the edge that ends the cycle.
package snslink_tb_model_pkg;

  import snslink_tb_crc_pkg::*;

  typedef logic [31:0] word_t;
  typedef logic [63:0] frame_word_t;

  typedef enum int unsigned {
    ST_IDLE,
    ST_SETUP,
    ST_LEAD,
    ST_TRAIL,
    ST_HOLD,
    ST_GAP
  } tstate_e;

  // Register offsets, from the Registers page.
  localparam logic [11:0] A_ID = 12'h000, A_CTRL = 12'h004, A_CMD = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C, A_IRQ_EN = 12'h010, A_STATE = 12'h014;
  localparam logic [11:0] A_PERIOD = 12'h018, A_MISS_CNT = 12'h01C, A_FORMAT = 12'h020;
  localparam logic [11:0] A_SCK = 12'h024, A_CS_TIME = 12'h028, A_FRAME = 12'h02C;
  localparam logic [11:0] A_TX_CMD = 12'h030, A_CRC_CFG = 12'h034, A_CRC_POLY = 12'h038;
  localparam logic [11:0] A_CRC_INIT = 12'h03C, A_CRC_XOROUT = 12'h040;
  localparam logic [11:0] A_TXCRC_CFG = 12'h044, A_TXCRC_POLY = 12'h048;
  localparam logic [11:0] A_TXCRC_INIT = 12'h04C, A_TXCRC_XOROUT = 12'h050;
  localparam logic [11:0] A_ERR_MASK_LO = 12'h054, A_ERR_MASK_HI = 12'h058;
  localparam logic [11:0] A_WARN_MASK_LO = 12'h05C, A_WARN_MASK_HI = 12'h060;
  localparam logic [11:0] A_ERR_THR = 12'h064, A_RES_STAT = 12'h070;
  localparam logic [11:0] A_RES_DATA_LO = 12'h074, A_RES_DATA_HI = 12'h078;
  localparam logic [11:0] A_RES_CRC = 12'h07C;
  localparam word_t ID_VALUE = 32'h534C_0001;

  // STATUS bits.
  localparam int unsigned S_DONE = 0, S_OK = 1, S_CRC_ERR = 2, S_TIMEOUT = 3, S_STUCK = 4;
  localparam int unsigned S_SENS_ERR = 5, S_SENS_WARN = 6, S_LINK_FAULT = 7, S_TRIG_MISS = 8;

  // A frame's flags, in the order of the result's flag field (ok at bit 0).
  typedef struct packed {
    bit sens_warn;
    bit sens_err;
    bit stuck_lo;
    bit stuck_hi;
    bit timeout;
    bit crc_err;
    bit ok;
  } flags_t;

  typedef struct packed {
    logic [15:0] count;
    frame_word_t data;
    logic [15:0] crc;
    flags_t      flags;
  } result_t;

  function automatic crc_params_t make_params(int width, crc_word_t poly, crc_word_t init,
                                              crc_word_t xorout, bit refout);
    crc_params_t params;
    params.name   = "";
    params.width  = width;
    params.poly   = poly;
    params.init   = init;
    params.xorout = xorout;
    params.refin  = 1'b0;
    params.refout = refout;
    params.check  = '0;
    return params;
  endfunction

  // -------------------------------------------------------------------------
  // Timing generator and frame sequencer (snslink_timing)
  // -------------------------------------------------------------------------
  typedef struct {
    bit          start;
    bit          cpol;
    bit          cpha;
    int unsigned half;     // H
    int unsigned setup;    // SU
    int unsigned hold;     // HO
    int unsigned gap;      // GP
    int unsigned periods;  // P
  } timing_in_t;

  class timing_model;
    tstate_e state;
    int unsigned cnt;
    int unsigned period_idx;
    bit sck;
    bit cs_n;
    bit sample;
    // Values of the current cycle (eval).
    bit ready;
    bit tx_next;
    bit tx_clear;
    bit accept;

    function new();
      reset();
    endfunction

    function void reset();
      state = ST_IDLE;
      cnt = 0;
      period_idx = 0;
      sck = 1'b0;
      cs_n = 1'b1;
      sample = 1'b0;
      ready = 1'b1;
      tx_next = 1'b0;
      tx_clear = 1'b0;
      accept = 1'b0;
    endfunction

    function void eval(timing_in_t in);
      bit lead_end;
      ready = state == ST_IDLE || (state == ST_GAP && cnt == in.gap - 1);
      lead_end = state == ST_LEAD && cnt == in.half - 1;
      if (!in.cpha) begin
        tx_next  = lead_end && period_idx + 1 < in.periods;
        tx_clear = lead_end && period_idx + 1 >= in.periods;
      end else begin
        tx_next  = state == ST_TRAIL && cnt == in.half - 1;
        tx_clear = state == ST_HOLD && cnt == in.hold - 1;
      end
      accept = in.start && ready;
    endfunction

    // eval(in) must have run in this cycle.
    function void step(timing_in_t in);
      tstate_e state_next;
      int unsigned cnt_next;
      bit sample_next;
      state_next = state;
      cnt_next = cnt + 1;
      sample_next = 1'b0;
      case (state)
        ST_IDLE: begin
          sck = in.cpol;
          cnt_next = 0;
          if (accept) begin
            state_next = ST_SETUP;
            cs_n = 1'b0;
          end
        end
        ST_SETUP: begin
          if (cnt == in.setup - 1) begin
            state_next = ST_LEAD;
            cnt_next = 0;
            period_idx = 0;
            sck = !in.cpol;
            sample_next = !in.cpha;
          end
        end
        ST_LEAD: begin
          if (cnt == in.half - 1) begin
            state_next = (period_idx + 1 < in.periods) ? ST_TRAIL : ST_HOLD;
            cnt_next = 0;
            sck = in.cpol;
            sample_next = in.cpha;
          end
        end
        ST_TRAIL: begin
          if (cnt == in.half - 1) begin
            state_next = ST_LEAD;
            cnt_next = 0;
            period_idx = period_idx + 1;
            sck = !in.cpol;
            sample_next = !in.cpha;
          end
        end
        ST_HOLD: begin
          if (cnt == in.hold - 1) begin
            state_next = ST_GAP;
            cnt_next = 0;
            cs_n = 1'b1;
          end
        end
        default: begin  // ST_GAP
          if (cnt == in.gap - 1) begin
            cnt_next = 0;
            if (accept) begin
              state_next = ST_SETUP;
              cs_n = 1'b0;
            end else begin
              state_next = ST_IDLE;
            end
          end
        end
      endcase
      state  = state_next;
      cnt    = cnt_next;
      sample = sample_next;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Sampler: MISO synchronizer, sample-delay line, start bit, positions
  // -------------------------------------------------------------------------
  typedef struct {
    bit          miso;          // the pin at the edge that ends the cycle
    bit          start;         // accept
    bit sample;                 // the timing generator's sample strobe (cycle S_j)
    int unsigned comp;
    int unsigned rx_len;
    bit          start_en;
    bit          start_pol;
    int unsigned window;        // WS
    bit          timing_ready;  // the timing generator's ready (IDLE, last GAP)
  } sampler_in_t;

  class sampler_model;
    bit sync_q[2];
    bit strobe_line[$];  // sample strobes of the last cycles, newest first
    int unsigned sample_idx;
    bit prev_sample;
    bit start_found;
    int unsigned start_k;
    int unsigned periods;
    bit active;
    // Values of the current cycle (eval).
    bit presented;
    bit bit_valid;
    bit bit_value;
    int unsigned bit_idx;
    bit last;
    bit timeout;
    bit rx_free;
    bit found_now;
    bit orphan;

    function new();
      reset();
    endfunction

    function void reset();
      sync_q = '{1'b0, 1'b0};
      strobe_line.delete();
      for (int idx = 0; idx < 34; idx++) strobe_line.push_back(1'b0);
      sample_idx = 0;
      prev_sample = 1'b0;
      start_found = 1'b0;
      start_k = 0;
      periods = 0;
      active = 1'b0;
      presented = 1'b0;
      bit_valid = 1'b0;
      bit_value = 1'b0;
      bit_idx = 0;
      last = 1'b0;
      timeout = 1'b0;
      rx_free = 1'b1;
      found_now = 1'b0;
      orphan = 1'b0;
    endfunction

    // The cycle about to run presents the frame's last sample.
    function bit last_due(int unsigned comp);
      bit strobe;
      strobe = strobe_line[comp+1];
      return active && strobe && sample_idx == periods - 1;
    endfunction

    // The cycle after the one about to run presents the last sample.
    function bit last_due_in_two(int unsigned comp);
      bit strobe_next;
      bit strobe_now;
      strobe_now  = strobe_line[comp+1];
      strobe_next = strobe_line[comp];
      return active && strobe_next && sample_idx + (strobe_now ? 1 : 0) == periods - 1;
    endfunction

    // The sample strobe of cycle c - comp - 2 presents its bit in cycle c.
    function void eval(sampler_in_t in);
      presented = strobe_line[in.comp+1] && active;
      bit_valid = 1'b0;
      bit_value = sync_q[1];
      bit_idx = 0;
      last = 1'b0;
      timeout = 1'b0;
      found_now = 1'b0;
      if (presented) begin
        if (!in.start_en) begin
          bit_valid = 1'b1;
          bit_idx   = sample_idx;
        end else if (start_found) begin
          bit_valid = 1'b1;
          bit_idx   = sample_idx - start_k - 1;
        end else if (sample_idx >= 1 && sample_idx <= in.window - 1 &&
                     bit_value == in.start_pol && prev_sample != in.start_pol) begin
          found_now = 1'b1;
        end
        last = sample_idx == periods - 1;
        timeout = last && in.start_en && !start_found;
      end
      // Architecture, The last bit: a frame whose last sample can no longer
      // come (the timing generator is ready again and no sample strobe is
      // on its way: none in the line up to the presenting tap, none in this
      // cycle) ends at once with a timeout verdict. Only an upset gets here.
      orphan = active && in.timing_ready && !in_flight(in.comp, in.sample);
      if (orphan) begin
        last = 1'b1;
        timeout = 1'b1;
      end
      rx_free = !active || last;
    endfunction

    // A sample strobe of the frame is still to be presented: the strobe of
    // this cycle, or one in the line at a tap up to the presenting one.
    function bit in_flight(int unsigned comp, bit sample_now);
      if (sample_now) return 1'b1;
      for (int unsigned tap = 0; tap <= comp + 1; tap++) if (strobe_line[tap]) return 1'b1;
      return 1'b0;
    endfunction

    function void step(sampler_in_t in);
      if (presented) begin
        if (found_now) begin
          start_found = 1'b1;
          start_k = sample_idx;
          periods = sample_idx + 1 + in.rx_len;
        end
        prev_sample = bit_value;
        sample_idx++;
      end
      if (last) active = 1'b0;
      if (in.start) begin
        sample_idx = 0;
        start_found = 1'b0;
        periods = in.start_en ? in.window + in.rx_len : in.rx_len;
        active = 1'b1;
      end
      // strobe_line[k] is the timing strobe of k cycles before the present
      // one; entry 0 is taken in from the strobe of this cycle.
      void'(strobe_line.pop_back());
      strobe_line.push_front(in.sample);
      // The accept clears the line: strobes of an earlier frame still in
      // it are never taken as samples of the new one.
      if (in.start) foreach (strobe_line[idx]) strobe_line[idx] = 1'b0;
      sync_q[1] = sync_q[0];
      sync_q[0] = in.miso;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Transmit shifter (snslink_tx)
  // -------------------------------------------------------------------------
  class tx_model;
    bit mosi;
    bit slots[$];
    int unsigned slot;

    function new();
      reset();
    endfunction

    function void reset();
      mosi = 1'b0;
      slots.delete();
      slot = 0;
    endfunction

    // The transmit slots: the NT command bits MSB first, then the WT
    // bits of their CRC (MSB or LSB first) when enabled and NT >= 1.
    static function void build(word_t cmd, int unsigned tx_len, bit txcrc_en, crc_params_t params,
                               bit field_lsb, ref bit slots_out[$]);
      bit message[$];
      crc_word_t value;
      slots_out.delete();
      for (int idx = int'(tx_len) - 1; idx >= 0; idx--) message.push_back(cmd[idx]);
      foreach (message[idx]) slots_out.push_back(message[idx]);
      if (txcrc_en && tx_len >= 1) begin
        value = snslink_tb_crc_pkg::crc_of_bits(params, message);
        for (int idx = 0; idx < params.width; idx++) begin
          slots_out.push_back(field_lsb ? value[idx] : value[params.width-1-idx]);
        end
      end
    endfunction

    function bit slot_bit(int unsigned index);
      return index < slots.size() ? slots[index] : 1'b0;
    endfunction

    function void step(bit load, bit next, bit clear, word_t cmd, int unsigned tx_len, bit txcrc_en,
                       crc_params_t params, bit field_lsb);
      if (load) begin
        build(cmd, tx_len, txcrc_en, params, field_lsb, slots);
        slot = 0;
        mosi = slot_bit(0);
      end else if (clear) begin
        mosi = 1'b0;
      end else if (next) begin
        slot++;
        mosi = slot_bit(slot);
      end
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // Validity checks (snslink_check) with the receive CRC register
  // -------------------------------------------------------------------------
  typedef struct {
    bit start;
    bit bit_valid;
    bit bit_value;
    int unsigned bit_idx;
    bit last;
    bit timeout;
    int unsigned rx_len;
    bit crc_en;
    int unsigned crc_pos;
    int unsigned crc_skip;
    bit field_lsb;
    bit stuck_en;
    bit err_pol;
    bit warn_pol;
    frame_word_t err_mask;
    frame_word_t warn_mask;
    int unsigned err_thr;
    bit link_clr;
  } check_in_t;

  class check_model;
    frame_word_t data;
    int unsigned err_cnt;
    bit link;
    // Values of the current cycle (eval).
    bit crc_bit;
    bit verdict;
    frame_word_t frame_data;
    crc_word_t frame_crc;
    flags_t flags;

    function new();
      reset();
    endfunction

    function void reset();
      data = '0;
      err_cnt = 0;
      link = 1'b0;
      crc_bit = 1'b0;
      verdict = 1'b0;
      frame_data = '0;
      frame_crc = '0;
      flags = '0;
    endfunction

    static function bit in_field(int unsigned pos, int unsigned crc_pos, int width);
      return pos >= crc_pos && pos < crc_pos + width;
    endfunction

    // Covered: a data bit outside the field and past the first CRC_SKIP.
    static function bit covered(int unsigned idx, int unsigned rx_len, int unsigned crc_pos,
                                int unsigned crc_skip, int width);
      int unsigned pos;
      pos = rx_len - 1 - idx;
      return idx >= crc_skip && !in_field(pos, crc_pos, width);
    endfunction

    // The received CRC field of a frame word.
    static function crc_word_t field_of(frame_word_t word, int unsigned crc_pos, int width,
                                        bit field_lsb);
      crc_word_t field;
      field = '0;
      for (int idx = 0; idx < width; idx++) begin
        if (crc_pos + idx < 64) field[idx] = word[crc_pos+idx];
      end
      return field_lsb ? reflect(field, width) : field;
    endfunction

    // crc_next: the receive CRC unit's final value including this cycle's
    // bit when it is covered (the block model passes its own CRC register).
    function void eval(check_in_t in, crc_params_t params, crc_word_t crc_next);
      int width;
      width = params.width;
      crc_bit = in.bit_valid && covered(in.bit_idx, in.rx_len, in.crc_pos, in.crc_skip, width);
      verdict = in.last;
      frame_data = data;
      if (in.bit_valid) frame_data[in.rx_len-1-in.bit_idx] = in.bit_value;
      frame_crc = crc_next;
      flags = '0;
      if (in.timeout) begin
        flags.timeout = 1'b1;
        frame_data = '0;
      end else begin
        frame_word_t in_frame;
        in_frame = (in.rx_len >= 64) ? '1 : ((64'd1 << in.rx_len) - 64'd1);
        flags.crc_err = in.crc_en &&
            crc_next != field_of(frame_data, in.crc_pos, width, in.field_lsb);
        flags.stuck_hi = in.stuck_en && ((frame_data & in_frame) == in_frame);
        flags.stuck_lo = in.stuck_en && ((frame_data & in_frame) == '0);
        for (int pos = 0; pos < int'(in.rx_len); pos++) begin
          if (in.err_mask[pos] && frame_data[pos] == in.err_pol) flags.sens_err = 1'b1;
          if (in.warn_mask[pos] && frame_data[pos] == in.warn_pol) flags.sens_warn = 1'b1;
        end
      end
      flags.ok = !(flags.timeout || flags.crc_err || flags.stuck_hi || flags.stuck_lo ||
                   flags.sens_err);
    endfunction

    function bit bad();
      return verdict && !flags.ok;
    endfunction

    function void step(check_in_t in);
      int unsigned base;
      int unsigned cnt_next;
      base = in.link_clr ? 0 : err_cnt;
      cnt_next = base;
      if (verdict) cnt_next = flags.ok ? 0 : ((base + 1 > 255) ? 255 : base + 1);
      link = (link && !in.link_clr) || (verdict && !flags.ok && cnt_next >= in.err_thr);
      err_cnt = cnt_next;
      if (in.start) data = '0;
      else if (in.bit_valid) data[in.rx_len-1-in.bit_idx] = in.bit_value;
    endfunction
  endclass

  // -------------------------------------------------------------------------
  // The whole block: registers, triggers, timing, sampler, CRC, check,
  // results, snapshot, status, interrupt, bus response, reset synchronizer
  // -------------------------------------------------------------------------
  typedef struct {
    bit          rst_n;      // rst_ni at the edge that ends the cycle
    bit          req_valid;
    bit          req_write;
    logic [11:0] req_addr;
    word_t       req_wdata;
    logic [3:0]  req_wstrb;
    bit          miso;
    bit          trig;
  } block_in_t;

  typedef struct {
    int unsigned sck_div_min;
    int unsigned sck_div_reset;
    int unsigned err_thr_max;
    int unsigned err_thr_reset;
  } block_cfg_t;

  class block_model;
    block_cfg_t cfg;
    timing_model timing;
    sampler_model sampler;
    tx_model tx;
    check_model check;

    // Reset synchronizer (two flops) of the block's reset.
    bit rst_chain[2];

    // Registers.
    bit ctrl_en;
    logic [1:0] trig_src;
    logic [8:0] status;  // bit 7 unused: LINK_FAULT reads the link flop
    logic [8:0] irq_en;
    logic [23:0] period;
    logic [15:0] miss_cnt;
    logic [8:0] format;
    logic [7:0] sck_div;
    logic [7:0] cs_setup, cs_hold, cs_gap;
    logic [6:0] rx_len;
    logic [5:0] tx_len;
    logic [7:0] start_tmo;
    logic [4:0] comp;
    word_t tx_cmd;
    logic [4:0] crc_width;
    bit crc_refout, crc_field_lsb;
    logic [5:0] crc_pos, crc_skip;
    logic [15:0] crc_poly, crc_init, crc_xorout;
    logic [4:0] txcrc_width;
    bit txcrc_refout, txcrc_field_lsb;
    logic [15:0] txcrc_poly, txcrc_init, txcrc_xorout;
    frame_word_t err_mask, warn_mask;
    logic [7:0] err_thr;

    // Triggers.
    bit start_cmd_q;
    logic [23:0] tmr;
    bit trig_sync_q[2];
    bit trig_prev_q;

    // Receive CRC register.
    crc_word_t crc_reg;

    // Results.
    result_t latest;
    result_t snapshot;
    bit res_valid;
    bit res_new;

    // Pins and bus response.
    bit irq;
    bit rsp_valid;
    word_t rsp_rdata;
    bit rsp_error;

    // Values of the current cycle (eval).
    bit in_reset;
    bit event_now;
    bit tick;
    bit ready;
    bit accept;
    bit miss;
    bit busy;
    bit bus_error;
    word_t read_data;
    bit link_clr;
    bit start_cmd;
    bit snap_read;
    crc_word_t crc_next_reg;
    timing_in_t tin;
    sampler_in_t sin;
    check_in_t cin;

    // Event counts of the model (for coverage and the bench's bookkeeping).
    longint unsigned accepts;
    longint unsigned misses;
    longint unsigned verdicts;
    longint unsigned locked_errors;

    function new(block_cfg_t cfg_in);
      cfg = cfg_in;
      timing = new();
      sampler = new();
      tx = new();
      check = new();
      accepts = 0;
      misses = 0;
      verdicts = 0;
      locked_errors = 0;
      reset();
    endfunction

    // Every flop of the block, and the reset synchronizer.
    function void reset();
      rst_chain = '{1'b0, 1'b0};
      reset_block();
    endfunction

    function void reset_block();
      timing.reset();
      sampler.reset();
      tx.reset();
      check.reset();
      ctrl_en = 1'b0;
      trig_src = 2'd0;
      status = '0;
      irq_en = '0;
      period = '0;
      miss_cnt = '0;
      format = '0;
      sck_div = 8'(cfg.sck_div_reset);
      cs_setup = '0;
      cs_hold = '0;
      cs_gap = '0;
      rx_len = 7'd32;
      tx_len = '0;
      start_tmo = '0;
      comp = '0;
      tx_cmd = '0;
      crc_width = 5'd6;
      crc_refout = 1'b0;
      crc_field_lsb = 1'b0;
      crc_pos = '0;
      crc_skip = '0;
      crc_poly = 16'h0003;
      crc_init = 16'h0000;
      crc_xorout = 16'h003F;
      txcrc_width = 5'd4;
      txcrc_refout = 1'b0;
      txcrc_field_lsb = 1'b0;
      txcrc_poly = 16'h0003;
      txcrc_init = '0;
      txcrc_xorout = '0;
      err_mask = '0;
      warn_mask = '0;
      err_thr = 8'(cfg.err_thr_reset);
      start_cmd_q = 1'b0;
      tmr = '0;
      trig_sync_q = '{1'b0, 1'b0};
      trig_prev_q = 1'b0;
      crc_reg = '0;
      latest = '0;
      snapshot = '0;
      res_valid = 1'b0;
      res_new = 1'b0;
      irq = 1'b0;
      rsp_valid = 1'b0;
      rsp_rdata = '0;
      rsp_error = 1'b0;
      in_reset = 1'b1;
      event_now = 1'b0;
      tick = 1'b0;
      ready = 1'b1;
      accept = 1'b0;
      miss = 1'b0;
      busy = 1'b0;
    endfunction

    // Field accessors.
    function bit cpol();
      return format[0];
    endfunction
    function bit cpha();
      return format[1];
    endfunction
    function bit start_en();
      return format[2];
    endfunction
    function bit start_pol();
      return format[3];
    endfunction
    function bit crc_en();
      return format[4];
    endfunction
    function bit txcrc_en();
      return format[5];
    endfunction
    function bit stuck_en();
      return format[6];
    endfunction
    function bit err_pol();
      return format[7];
    endfunction
    function bit warn_pol();
      return format[8];
    endfunction
    function int unsigned half();
      return int'(sck_div) + 2;
    endfunction

    function crc_params_t rx_params();
      return make_params(int'(crc_width), crc_poly, crc_init, crc_xorout, crc_refout);
    endfunction

    function crc_params_t tx_params();
      return make_params(int'(txcrc_width), txcrc_poly, txcrc_init, txcrc_xorout, txcrc_refout);
    endfunction

    function word_t frame_reg();
      return {3'b0, comp, start_tmo, 2'b0, tx_len, 1'b0, rx_len};
    endfunction

    function word_t crc_cfg_reg();
      return {2'b0, crc_skip, 2'b0, crc_pos, 6'b0, crc_field_lsb, crc_refout, 3'b0, crc_width};
    endfunction

    function word_t txcrc_cfg_reg();
      return {22'b0, txcrc_field_lsb, txcrc_refout, 3'b0, txcrc_width};
    endfunction

    function word_t status_reg();
      word_t value;
      value = word_t'(status);
      value[S_LINK_FAULT] = check.link;
      return value;
    endfunction

    function word_t res_stat_reg();
      return {
        8'b0,
        latest.flags.sens_warn,
        latest.flags.sens_err,
        latest.flags.stuck_lo,
        latest.flags.stuck_hi,
        latest.flags.timeout,
        latest.flags.crc_err,
        latest.flags.ok,
        res_new,
        latest.count
      };
    endfunction

    static function bit is_locked(logic [11:0] word);
      return word inside {A_FORMAT, A_SCK, A_CS_TIME, A_FRAME, A_CRC_CFG, A_CRC_POLY,
                          A_CRC_INIT, A_CRC_XOROUT, A_TXCRC_CFG, A_TXCRC_POLY, A_TXCRC_INIT,
                          A_TXCRC_XOROUT, A_ERR_MASK_LO, A_ERR_MASK_HI, A_WARN_MASK_LO,
                          A_WARN_MASK_HI, A_ERR_THR};
    endfunction

    static function bit is_read_only(logic [11:0] word);
      return word inside {A_ID, A_STATE, A_RES_STAT, A_RES_DATA_LO, A_RES_DATA_HI, A_RES_CRC};
    endfunction

    static function bit is_mapped(logic [11:0] word);
      return word <= A_RES_CRC && word != 12'h068 && word != 12'h06C;
    endfunction

    function word_t read_value(logic [11:0] word);
      case (word)
        A_ID: return ID_VALUE;
        A_CTRL: return {29'b0, trig_src, ctrl_en};
        A_STATUS: return status_reg();
        A_IRQ_EN: return word_t'(irq_en);
        A_STATE: return {16'b0, 8'(check.err_cnt), 6'b0, check.link, busy};
        A_PERIOD: return word_t'(period);
        A_MISS_CNT: return word_t'(miss_cnt);
        A_FORMAT: return word_t'(format);
        A_SCK: return word_t'(sck_div);
        A_CS_TIME: return {8'b0, cs_gap, cs_hold, cs_setup};
        A_FRAME: return frame_reg();
        A_TX_CMD: return tx_cmd;
        A_CRC_CFG: return crc_cfg_reg();
        A_CRC_POLY: return word_t'(crc_poly);
        A_CRC_INIT: return word_t'(crc_init);
        A_CRC_XOROUT: return word_t'(crc_xorout);
        A_TXCRC_CFG: return txcrc_cfg_reg();
        A_TXCRC_POLY: return word_t'(txcrc_poly);
        A_TXCRC_INIT: return word_t'(txcrc_init);
        A_TXCRC_XOROUT: return word_t'(txcrc_xorout);
        A_ERR_MASK_LO: return err_mask[31:0];
        A_ERR_MASK_HI: return err_mask[63:32];
        A_WARN_MASK_LO: return warn_mask[31:0];
        A_WARN_MASK_HI: return warn_mask[63:32];
        A_ERR_THR: return word_t'(err_thr);
        A_RES_STAT: return res_stat_reg();
        A_RES_DATA_LO: return snapshot.data[31:0];
        A_RES_DATA_HI: return snapshot.data[63:32];
        // RES_CRC: the snapshot's CRC and, in 31:16, the snapshot's COUNT.
        A_RES_CRC: return {snapshot.count, snapshot.crc};
        default: return '0;  // CMD reads 0
      endcase
    endfunction

    static function word_t merge(word_t current, word_t wdata, logic [3:0] wstrb);
      word_t merged;
      merged = current;
      for (int idx = 0; idx < 4; idx++) if (wstrb[idx]) merged[idx*8+:8] = wdata[idx*8+:8];
      return merged;
    endfunction

    static function int unsigned clamp(int unsigned value, int unsigned low, int unsigned high);
      if (value < low) return low;
      if (value > high) return high;
      return value;
    endfunction

    // The values of the cycle, from the registers and the inputs.
    function void eval(block_in_t in);
      logic [11:0] word;
      bit rx_event;
      bit write_ok;
      in_reset = !in.rst_n || !rst_chain[1];
      word = {in.req_addr[11:2], 2'b00};
      // Triggers and ready.
      tick = ctrl_en && trig_src == 2'd1 && tmr >= period;
      rx_event = trig_src == 2'd2 && trig_sync_q[1] && !trig_prev_q;
      event_now = start_cmd_q || tick || rx_event;
      // Sampler first: ready needs its rx_free; the sampler needs the timing
      // generator's ready, which depends on its state only.
      tin.start = 1'b0;
      tin.cpol = cpol();
      tin.cpha = cpha();
      tin.half = half();
      tin.setup = int'(cs_setup) + 1;
      tin.hold = int'(cs_hold) + 1;
      tin.gap = int'(cs_gap) + 1;
      tin.periods = sampler.periods;
      timing.eval(tin);
      sin.timing_ready = timing.ready;
      sin.miso = in.miso;
      sin.start = 1'b0;
      sin.sample = timing.sample;
      sin.comp = int'(comp);
      sin.rx_len = int'(rx_len);
      sin.start_en = start_en();
      sin.start_pol = start_pol();
      sin.window = int'(start_tmo) + 1;
      sampler.eval(sin);
      ready = timing.ready && sampler.rx_free;
      busy = !ready;
      accept = ctrl_en && event_now && ready;
      miss = ctrl_en && event_now && !ready;
      tin.start = accept;
      timing.eval(tin);
      sin.start = accept;
      // Bus decode.
      bus_error = 1'b0;
      read_data = '0;
      link_clr  = 1'b0;
      start_cmd = 1'b0;
      snap_read = 1'b0;
      if (in.req_valid) begin
        if (!is_mapped(word)) bus_error = 1'b1;
        else if (in.req_write && is_read_only(word)) bus_error = 1'b1;
        else if (in.req_write && is_locked(word) && (busy || accept)) bus_error = 1'b1;
        write_ok = in.req_write && !bus_error;
        if (!in.req_write && !bus_error) read_data = read_value(word);
        if (!in.req_write && !bus_error && word == A_RES_STAT) snap_read = 1'b1;
        if (write_ok && word == A_STATUS && in.req_wstrb[0] && in.req_wdata[S_LINK_FAULT]) begin
          link_clr = 1'b1;
        end
        if (write_ok && word == A_CMD && in.req_wstrb[0] && in.req_wdata[0]) start_cmd = 1'b1;
      end
      // Receive CRC and the check.
      cin.start = accept;
      cin.bit_valid = sampler.bit_valid;
      cin.bit_value = sampler.bit_value;
      cin.bit_idx = sampler.bit_idx;
      cin.last = sampler.last;
      cin.timeout = sampler.timeout;
      cin.rx_len = int'(rx_len);
      cin.crc_en = crc_en();
      cin.crc_pos = int'(crc_pos);
      cin.crc_skip = int'(crc_skip);
      cin.field_lsb = crc_field_lsb;
      cin.stuck_en = stuck_en();
      cin.err_pol = err_pol();
      cin.warn_pol = warn_pol();
      cin.err_mask = err_mask;
      cin.warn_mask = warn_mask;
      cin.err_thr = int'(err_thr);
      cin.link_clr = link_clr;
      crc_next_reg = crc_reg;
      if (sampler.bit_valid && check_model::covered(
              sampler.bit_idx, int'(rx_len), int'(crc_pos), int'(crc_skip), int'(crc_width)
          )) begin
        crc_next_reg = snslink_tb_crc_pkg::step(rx_params(), crc_reg, sampler.bit_value);
      end
      check.eval(cin, rx_params(), snslink_tb_crc_pkg::finish(rx_params(), crc_next_reg));
    endfunction

    // The edge that ends the cycle; eval(in) must have run in this cycle.
    function void step(block_in_t in);
      logic [11:0] word;
      word_t merged;
      bit write_ok;
      if (!in.rst_n) begin
        reset();
        return;
      end
      if (!rst_chain[1]) begin
        rst_chain[1] = rst_chain[0];
        rst_chain[0] = 1'b1;
        reset_block();
        return;
      end
      word = {in.req_addr[11:2], 2'b00};
      write_ok = in.req_valid && in.req_write && !bus_error;
      if (accept) accepts++;
      if (miss) misses++;
      if (check.verdict) verdicts++;
      if (in.req_valid && in.req_write && is_locked(word) && (busy || accept)) locked_errors++;
      // Results and snapshot (the snapshot takes the result before the
      // one written in the same cycle).
      if (snap_read) snapshot = latest;
      res_valid = check.verdict;
      if (check.verdict) begin
        latest.count = latest.count + 16'd1;
        latest.data = check.frame_data;
        latest.crc = check.frame_crc;
        latest.flags = check.flags;
        res_new = 1'b1;
      end else if (snap_read) begin
        res_new = 1'b0;
      end
      // Interrupt from the status of this cycle.
      irq = |(status_reg() & word_t'(irq_en));
      // Status: W1C, a set wins.
      if (write_ok && word == A_STATUS) begin
        word_t clear;
        clear  = merge('0, in.req_wdata, in.req_wstrb);
        status = status & ~clear[8:0];
      end
      if (check.verdict) begin
        status[S_DONE] = 1'b1;
        if (check.flags.ok) status[S_OK] = 1'b1;
        if (check.flags.crc_err) status[S_CRC_ERR] = 1'b1;
        if (check.flags.timeout) status[S_TIMEOUT] = 1'b1;
        if (check.flags.stuck_hi || check.flags.stuck_lo) status[S_STUCK] = 1'b1;
        if (check.flags.sens_err) status[S_SENS_ERR] = 1'b1;
        if (check.flags.sens_warn) status[S_SENS_WARN] = 1'b1;
      end
      if (miss) status[S_TRIG_MISS] = 1'b1;
      status[S_LINK_FAULT] = 1'b0;
      // Missed triggers: a write with a strobe loads the merged value and
      // wins; a write with no strobe changes nothing (the miss counts).
      if (write_ok && word == A_MISS_CNT && in.req_wstrb != 4'b0000) begin
        miss_cnt = 16'(merge(word_t'(miss_cnt), in.req_wdata, in.req_wstrb));
      end else if (miss && miss_cnt != 16'hFFFF) begin
        miss_cnt = miss_cnt + 16'd1;
      end
      // Trigger flops.
      tmr = (!(ctrl_en && trig_src == 2'd1) || tick) ? '0 : tmr + 24'd1;
      start_cmd_q = start_cmd;
      trig_prev_q = trig_sync_q[1];
      trig_sync_q[1] = trig_sync_q[0];
      trig_sync_q[0] = in.trig;
      // Frame units (they read the registers of this cycle).
      tx.step(accept, timing.tx_next, timing.tx_clear, tx_cmd, int'(tx_len), txcrc_en(),
              tx_params(), txcrc_field_lsb);
      timing.step(tin);
      sampler.step(sin);
      check.step(cin);
      if (accept) crc_reg = crc_init & width_mask(int'(crc_width));
      else crc_reg = crc_next_reg;
      // Register writes.
      if (write_ok) begin
        merged = merge(read_value(word), in.req_wdata, in.req_wstrb);
        case (word)
          A_CTRL: begin
            ctrl_en  = merged[0];
            trig_src = merged[2:1];
          end
          A_IRQ_EN: irq_en = merged[8:0];
          A_PERIOD: period = merged[23:0];
          A_FORMAT: format = merged[8:0];
          A_SCK: sck_div = 8'(clamp(int'(merged[7:0]), cfg.sck_div_min, 255));
          A_CS_TIME: begin
            cs_setup = merged[7:0];
            cs_hold  = merged[15:8];
            cs_gap   = merged[23:16];
          end
          A_FRAME: begin
            rx_len = 7'(clamp(int'(merged[6:0]), 8, 64));
            tx_len = 6'(clamp(int'(merged[13:8]), 0, 32));
            start_tmo = merged[23:16];
            comp = merged[28:24];
          end
          A_TX_CMD: tx_cmd = merged;
          A_CRC_CFG: begin
            crc_width = 5'(clamp(int'(merged[4:0]), 3, 16));
            crc_refout = merged[8];
            crc_field_lsb = merged[9];
            crc_pos = merged[21:16];
            crc_skip = merged[29:24];
          end
          A_CRC_POLY: crc_poly = merged[15:0];
          A_CRC_INIT: crc_init = merged[15:0];
          A_CRC_XOROUT: crc_xorout = merged[15:0];
          A_TXCRC_CFG: begin
            txcrc_width = 5'(clamp(int'(merged[4:0]), 3, 16));
            txcrc_refout = merged[8];
            txcrc_field_lsb = merged[9];
          end
          A_TXCRC_POLY: txcrc_poly = merged[15:0];
          A_TXCRC_INIT: txcrc_init = merged[15:0];
          A_TXCRC_XOROUT: txcrc_xorout = merged[15:0];
          A_ERR_MASK_LO: err_mask[31:0] = merged;
          A_ERR_MASK_HI: err_mask[63:32] = merged;
          A_WARN_MASK_LO: warn_mask[31:0] = merged;
          A_WARN_MASK_HI: warn_mask[63:32] = merged;
          A_ERR_THR: err_thr = 8'(clamp(int'(merged[7:0]), 1, cfg.err_thr_max));
          default: ;
        endcase
      end
      // Bus response of this cycle's request.
      rsp_valid = in.req_valid;
      rsp_error = in.req_valid && bus_error;
      rsp_rdata = (in.req_valid && !in.req_write && !bus_error) ? read_data : '0;
    endfunction
  endclass

endpackage
