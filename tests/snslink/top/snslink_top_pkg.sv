// Environment of the snslink top-level bench: random configurations, the
// sensor's frame plans, the per-cycle driver of the bus and the trigger
// pin, the scoreboard against the block model (every pin and bus response
// in every cycle), the per-frame checks against the sensor's intent, the
// never-torn reads, resets in operation and the directed corners.
package snslink_top_pkg;

  import snslink_tb_crc_pkg::*;
  import snslink_tb_model_pkg::*;
  import snslink_tb_sensor_pkg::*;

  typedef cmn_pkg::reg_req_t reg_req_t;
  typedef cmn_pkg::reg_rsp_t reg_rsp_t;

  // The bench's CFG: the default floors and ceilings, or (bench
  // snslink_top_floor) an SCK_DIV floor, other reset values and a higher
  // ERR_THR ceiling.
`ifdef SNSLINK_TB_FLOOR_CFG
  localparam snslink_pkg::snslink_cfg_t TB_CFG = '{
      sck_div_min: 3,
      sck_div_reset: 7,
      err_thr_max: 40,
      err_thr_reset: 9
  };
  localparam string BENCH_NAME = "snslink_top_floor";
`else
  localparam snslink_pkg::snslink_cfg_t TB_CFG = snslink_pkg::SNSLINK_CFG_DEFAULT;
  localparam string BENCH_NAME = "snslink_top";
`endif

  // The reset pulse of test reset_glitch, in time units after a rising
  // edge: the clock is high for 5 and low for 5, so the pulse falls 1 into
  // the low phase and rises 2 later, before the next rising edge.
  localparam int unsigned GLITCH_FALL = 6;
  localparam int unsigned GLITCH_WIDTH = 2;

  // ---------------------------------------------------------------------------
  // One configuration of the block and of the sensor, drawn by the solver
  // once an episode (scalars only; masks and derived values afterwards).
  // ---------------------------------------------------------------------------
  class link_cfg;
    rand bit cpol;
    rand bit cpha;
    rand bit start_en;
    rand bit start_pol;
    rand bit crc_en;
    rand bit txcrc_en;
    rand bit stuck_en;
    rand bit err_pol;
    rand bit warn_pol;
    rand bit [7:0] sck_div;
    rand bit [7:0] setup;
    rand bit [7:0] hold;
    rand bit [7:0] gap;
    rand bit [6:0] rx_len;
    rand bit [5:0] tx_len;
    rand bit [7:0] start_tmo;
    rand bit [4:0] width;
    rand bit [15:0] poly;
    rand bit [15:0] init;
    rand bit [15:0] xorout;
    rand bit refout;
    rand bit field_lsb;
    rand bit [1:0] pos_kind;  // 0 first to arrive, 1 last, 2 anywhere
    rand bit [5:0] crc_skip;
    rand bit use_catalogue;
    rand bit [4:0] txwidth;
    rand bit [15:0] txpoly;
    rand bit [15:0] txinit;
    rand bit [15:0] txxorout;
    rand bit txrefout;
    rand bit txfield_lsb;
    rand bit [7:0] err_thr;
    rand bit [1:0] trig_src;
    rand bit idle_level;
    rand bit [1:0] comp_kind;  // 0 zero, 1 largest, 2 anywhere
    rand bit [2:0] period_kind;
    // Derived in post_randomize.
    bit [5:0] crc_pos;
    bit [4:0] comp;
    int unsigned sensor_delay;
    logic [63:0] err_mask;
    logic [63:0] warn_mask;
    bit [23:0] period;
    word_t tx_cmd;
    // Directed tests fix fields and call derive() themselves.
    bit fixed_comp;
    bit fixed_pos;

    constraint c_sck {
      sck_div dist {
        8'd0 := 25,
        8'd1 := 10,
        [8'd2 : 8'd8] :/ 40,
        [8'd9 : 8'd20] :/ 20,
        [8'd21 : 8'd60] :/ 5
      };
    }
    constraint c_cs {
      setup dist {
        8'd0 := 30,
        [8'd1 : 8'd5] :/ 45,
        [8'd6 : 8'd40] :/ 22,
        8'd255 := 3
      };
      hold dist {
        8'd0 := 30,
        [8'd1 : 8'd5] :/ 45,
        [8'd6 : 8'd40] :/ 22,
        8'd255 := 3
      };
      gap dist {
        8'd0 := 30,
        [8'd1 : 8'd5] :/ 45,
        [8'd6 : 8'd40] :/ 22,
        8'd255 := 3
      };
    }
    constraint c_len {
      rx_len dist {
        7'd8 := 15,
        7'd64 := 15,
        [7'd9 : 7'd63] :/ 70
      };
      width inside {[5'd3 : 5'd16]};
      7'(width) + 7'd2 <= rx_len;
      tx_len dist {
        6'd0 := 20,
        6'd32 := 15,
        [6'd1 : 6'd31] :/ 65
      };
      txwidth inside {[5'd3 : 5'd16]};
      crc_skip dist {
        6'd0 := 50,
        6'd1 := 30,
        [6'd2 : 6'd6] :/ 20
      };
    }
    constraint c_start {
      start_en dist {
        1'b1 := 3,
        1'b0 := 7
      };
      start_tmo dist {
        8'd0 := 3,
        8'd1 := 10,
        [8'd2 : 8'd39] :/ 87
      };
    }
    constraint c_crc {
      poly[0] == 1'b1;
      txpoly[0] == 1'b1;
      crc_en dist {
        1'b1 := 85,
        1'b0 := 15
      };
      stuck_en dist {
        1'b1 := 7,
        1'b0 := 3
      };
      pos_kind != 2'd3;
    }
    constraint c_misc {
      err_thr dist {
        8'd0 := 5,
        8'd1 := 20,
        [8'd2 : 8'd5] :/ 50,
        [8'd6 : 8'd16] :/ 20,
        8'd255 := 5
      };
      comp_kind != 2'd3;
      period_kind dist {
        [3'd0 : 3'd5] :/ 60,
        3'd6 := 30,
        3'd7 := 10
      };
    }

    function void post_randomize();
      fixed_comp = 1'b0;
      fixed_pos  = 1'b0;
      if (use_catalogue) pick_catalogue();
      derive();
    endfunction

    // A catalogue parameter set of a width that fits the frame.
    function void pick_catalogue();
      crc_params_t entries[$];
      crc_params_t fits[$];
      catalogue(entries);
      foreach (entries[idx])
      if (entries[idx].width + 2 <= int'(rx_len)) fits.push_back(entries[idx]);
      if (fits.size() == 0) return;
      begin
        crc_params_t chosen;
        chosen = fits[$urandom_range(0, fits.size()-1)];
        width  = 5'(chosen.width);
        poly   = chosen.poly;
        init   = chosen.init;
        xorout = chosen.xorout;
        refout = chosen.refout;
      end
    endfunction

    function int unsigned half();
      return int'(sck_div) + 2;
    endfunction

    // The sensor delays d that sample right with this COMP (Architecture,
    // MISO sampling): every bit on the line from its launch plus d until
    // the next launch plus d, around the sample at S_j + D.
    function void delay_window(int unsigned comp_value, output int lowest, output int highest);
      int h;
      int d;
      h = int'(half());
      d = int'(comp_value);
      lowest = d - h + 1;
      if (cpha) begin
        if (d - (int'(hold) + 1) + 1 > lowest) lowest = d - (int'(hold) + 1) + 1;
      end
      if (lowest < 0) lowest = 0;
      highest = d + h;
      if (!cpha && d + int'(setup) + 1 < highest) highest = d + int'(setup) + 1;
    endfunction

    // The largest COMP the start-bit mode allows (Architecture, Start bit).
    function int unsigned comp_limit();
      int limit;
      if (!start_en) return 31;
      limit = cpha ? 2 * int'(half()) * int'(rx_len) - 4 :
          2 * int'(half()) * int'(rx_len) + int'(half()) - 4;
      return (limit > 31) ? 31 : int'(limit);
    endfunction

    function int unsigned frame_clocks();
      int unsigned periods;
      periods = int'(rx_len) + (start_en ? int'(start_tmo) + 1 : 0);
      return int'(setup) + 1 + (2 * periods - 1) * half() + int'(hold) + 1 + int'(gap) + 1;
    endfunction

    function void derive();
      int lowest;
      int highest;
      int unsigned limit;
      // The block stores SCK_DIV as at least the CFG floor (the clamps test
      // writes below it on purpose).
      if (int'(sck_div) < int'(TB_CFG.sck_div_min)) sck_div = 8'(TB_CFG.sck_div_min);
      if (!fixed_pos) begin
        case (pos_kind)
          2'd0: crc_pos = 6'(int'(rx_len) - int'(width));
          2'd1: crc_pos = 6'd0;
          default: crc_pos = 6'($urandom_range(0, int'(rx_len) - int'(width)));
        endcase
      end
      limit = comp_limit();
      if (!fixed_comp) begin
        case (comp_kind)
          2'd0: comp = 5'd0;
          2'd1: comp = 5'(limit);
          default: comp = 5'($urandom_range(0, limit));
        endcase
      end
      delay_window(int'(comp), lowest, highest);
      sensor_delay = $urandom_range(lowest, highest);
      // Sensor error and warning bits outside the CRC field.
      err_mask = '0;
      warn_mask = '0;
      repeat ($urandom_range(
          0, 3
      )) begin
        int unsigned pos;
        pos = $urandom_range(0, int'(rx_len) - 1);
        if (!in_field(pos)) err_mask[pos] = 1'b1;
      end
      repeat ($urandom_range(
          0, 2
      )) begin
        int unsigned pos;
        pos = $urandom_range(0, int'(rx_len) - 1);
        if (!in_field(pos) && !err_mask[pos]) warn_mask[pos] = 1'b1;
      end
      keep_free_position();
      tx_cmd = $urandom();
      case (period_kind)
        3'd0: period = 24'($urandom_range(0, 3));
        3'd1, 3'd2: period = 24'($urandom_range(frame_clocks() / 2, frame_clocks()));
        // Ticks PERIOD + 1 apart land in the last GAP cycle of the frame
        // before when that is the frame's length.
        3'd6: period = 24'(frame_clocks() - 1);
        default: period = 24'($urandom_range(frame_clocks(), 3 * frame_clocks()));
      endcase
    endfunction

    // One data position outside the CRC field stays free of sensor bits.
    // With every such position forced to its inactive level, a short frame
    // can allow only an all-zero or all-one word (its CRC included), which
    // the stuck check rightly flags (Architecture, Validity) although the
    // sensor meant a clean frame; the bench's clean plans need one free bit.
    function void keep_free_position();
      int first_masked;
      first_masked = -1;
      for (int pos = 0; pos < int'(rx_len); pos++) begin
        if (in_field(pos)) continue;
        if (!err_mask[pos] && !warn_mask[pos]) return;
        if (first_masked < 0) first_masked = pos;
      end
      if (first_masked >= 0) begin
        err_mask[first_masked]  = 1'b0;
        warn_mask[first_masked] = 1'b0;
      end
    endfunction

    function bit in_field(int unsigned pos);
      return pos >= crc_pos && pos < int'(crc_pos) + int'(width);
    endfunction

    function crc_params_t rx_params();
      return make_params(int'(width), poly, init, xorout, refout);
    endfunction

    function crc_params_t tx_params();
      return make_params(int'(txwidth), txpoly, txinit, txxorout, txrefout);
    endfunction

    function string describe();
      return $sformatf(
          "cpol %0d cpha %0d H %0d SU %0d HO %0d GP %0d N %0d NT %0d txcrc %0d/%0d start %0d/%0d WS %0d D %0d d %0d W %0d poly %h init %h xor %h ref %0d lsb %0d pos %0d skip %0d crc_en %0d stuck %0d thr %0d src %0d period %0d",
          cpol,
          cpha,
          half(),
          int'(setup) + 1,
          int'(hold) + 1,
          int'(gap) + 1,
          rx_len,
          tx_len,
          txcrc_en,
          txwidth,
          start_en,
          start_pol,
          int'(start_tmo) + 1,
          comp,
          sensor_delay,
          width,
          poly,
          init,
          xorout,
          refout,
          field_lsb,
          crc_pos,
          crc_skip,
          crc_en,
          stuck_en,
          err_thr,
          trig_src,
          period
      );
    endfunction
  endclass

  // Pins and response of one cycle, captured in the middle of the cycle.
  typedef struct {
    logic rst_n;
    logic sck;
    logic cs_n;
    logic mosi;
    logic miso;
    logic trig;
    logic irq;
    logic link_fault;
    logic res_valid;
    snslink_pkg::result_t res;
  } pins_t;

  class snslink_env;
    virtual snslink_tb_if vif;
    virtual cmn_bus_if bvif;
    cmn_tb_pkg::cmn_tb_report report;
    cmn_tb_pkg::cmn_bus_driver drv;
    block_model model;
    snslink_tb_sensor sensor;
    link_cfg cfg;

    string test_name;
    string run_id;
    longint unsigned cyc;
    pins_t mid;
    reg_req_t bus_plan[$];
    reg_req_t last_req;
    reg_rsp_t last_rsp;
    // A request to drive in the next verdict cycle (c_L), once.
    reg_req_t verdict_req;
    // A request to drive in the cycle before the next c_L (a single shot
    // then arrives in c_L), once.
    reg_req_t pre_verdict_req;
    longint unsigned verdict_hits;
    bit traffic_on;
    int unsigned rate_snapshot;  // per mille of cycles
    int unsigned rate_random;
    int unsigned rate_w1c;
    int unsigned rate_locked;
    int unsigned rate_start;
    bit trig_random;
    int unsigned trig_left;
    bit trig_level;
    // Reset in operation: cycles left low, edges left in the release.
    int unsigned rst_low_left;
    int unsigned rst_quiet_left;
    longint unsigned plan_ids;
    int unsigned settle_cycles;
    longint unsigned trace_from;
    longint unsigned trace_to;

    // Scoreboard figures.
    longint unsigned cycles_compared;
    longint unsigned pin_mismatch_cycles;
    longint unsigned timing_pin_mismatches;  // sck, cs, mosi
    longint unsigned frames_judged;
    longint unsigned verdict_on_time;
    longint unsigned verdict_late;
    longint unsigned frames_timed;
    longint unsigned frames_timed_mode[4];
    longint unsigned frames_timed_start;
    longint unsigned timing_errors;
    longint unsigned gaps_checked;
    longint unsigned mosi_frames_checked;
    longint unsigned clean_frames;
    longint unsigned clean_flagged;
    longint unsigned fault_frames[NUM_FAULTS];
    longint unsigned fault_flagged[NUM_FAULTS];
    longint unsigned snapshot_sets;
    longint unsigned torn_words_checked;
    longint unsigned resets;
    longint unsigned resets_in_frame;
    longint unsigned locked_errors_seen;
    longint unsigned episodes;
    // Frames ended by the orphan-frame rule after a deposited upset.
    longint unsigned orphans_judged;
    longint unsigned orphans_on_time;
    // From a deposited upset until its orphan verdict; at any other time
    // an orphan verdict of the model is an error (never in operation).
    bit upset_armed;
    // History of results by frame count (from res_o), for the torn check.
    result_t history[logic [15:0]];
    bit snap_known;
    result_t snap_expect;
    longint unsigned last_cs_rise;
    bit last_cs_rise_known;
    int unsigned last_gap;

    // Cover points of the Verification page.
    int unsigned cov_mode[4];
    int unsigned cov_h2, cov_n8, cov_n64, cov_comp0, cov_comp31, cov_nt0, cov_nt32_txcrc;
    int unsigned cov_start_k1, cov_start_klast, cov_timeout, cov_pos_first, cov_pos_last;
    int unsigned cov_flag[7];
    int unsigned cov_thr_reached, cov_link_cleared, cov_miss_src[3];
    int unsigned cov_accept_in_last_bit, cov_snap_in_verdict, cov_locked_error, cov_reset_in_frame;
    int unsigned cov_tick_last_gap;
    // A missed trigger in the cycle of a MISS_CNT write.
    int unsigned cov_miss_write;

    function new(virtual snslink_tb_if vif_in, virtual cmn_bus_if bvif_in);
      block_cfg_t mcfg;
      vif = vif_in;
      bvif = bvif_in;
      report = new("snslink_top");
      drv = new(bvif_in, report);
      mcfg.sck_div_min = TB_CFG.sck_div_min;
      mcfg.sck_div_reset = TB_CFG.sck_div_reset;
      mcfg.err_thr_max = TB_CFG.err_thr_max;
      mcfg.err_thr_reset = TB_CFG.err_thr_reset;
      model = new(mcfg);
      sensor = new(vif_in);
      cfg = new();
      cyc = 0;
      last_req = '0;
      last_rsp = '0;
      verdict_req = '0;
      pre_verdict_req = '0;
      verdict_hits = 0;
      traffic_on = 1'b0;
      rate_snapshot = 20;
      rate_random = 10;
      rate_w1c = 5;
      rate_locked = 5;
      rate_start = 0;
      trig_random = 1'b0;
      trig_left = 0;
      trig_level = 1'b0;
      rst_low_left = 0;
      rst_quiet_left = 0;
      plan_ids = 0;
      settle_cycles = 0;
      void'($value$plusargs("settle=%d", settle_cycles));
      trace_from = 64'hFFFF_FFFF_FFFF_FFFF;
      trace_to   = 0;
      void'($value$plusargs("trace_from=%d", trace_from));
      void'($value$plusargs("trace_to=%d", trace_to));
      cycles_compared = 0;
      pin_mismatch_cycles = 0;
      timing_pin_mismatches = 0;
      frames_judged = 0;
      verdict_on_time = 0;
      verdict_late = 0;
      frames_timed = 0;
      foreach (frames_timed_mode[idx]) frames_timed_mode[idx] = 0;
      frames_timed_start = 0;
      timing_errors = 0;
      gaps_checked = 0;
      mosi_frames_checked = 0;
      clean_frames = 0;
      clean_flagged = 0;
      foreach (fault_frames[idx]) begin
        fault_frames[idx]  = 0;
        fault_flagged[idx] = 0;
      end
      snapshot_sets = 0;
      torn_words_checked = 0;
      resets = 0;
      resets_in_frame = 0;
      locked_errors_seen = 0;
      episodes = 0;
      orphans_judged = 0;
      orphans_on_time = 0;
      upset_armed = 1'b0;
      cov_miss_write = 0;
      snap_known = 1'b1;
      snap_expect = '0;
      last_cs_rise_known = 1'b0;
      last_gap = 1;
    endfunction

    // ------------------------------------------------------------------
    // The middle of every cycle: the sensor acts on the pins, then every
    // pin of the cycle is captured (nothing changes until the next edge).
    // ------------------------------------------------------------------
    function void mid_cycle();
      // The cycle in progress ends with edge cyc + 1.
      sensor.tick(cyc + 1);
      mid.rst_n = vif.rst_n;
      mid.sck = vif.sck;
      mid.cs_n = vif.cs_n;
      mid.mosi = vif.mosi;
      mid.miso = vif.miso;
      mid.trig = vif.trig;
      mid.irq = vif.irq;
      mid.link_fault = vif.link_fault;
      mid.res_valid = vif.res_valid;
      mid.res = vif.res;
    endfunction

    static function reg_req_t rd(logic [11:0] addr);
      return cmn_tb_pkg::cmn_bus_driver::make_req(1'b0, addr);
    endfunction

    static function reg_req_t wr(logic [11:0] addr, word_t data, logic [3:0] strb = 4'hF);
      return cmn_tb_pkg::cmn_bus_driver::make_req(1'b1, addr, data, strb);
    endfunction

    // ------------------------------------------------------------------
    // One cycle: bus request and trigger level for the coming edge, the
    // edge, the comparison of the cycle that ended there, the model's edge.
    // ------------------------------------------------------------------
    task automatic tick();
      reg_req_t  req;
      reg_rsp_t  rsp;
      block_in_t in;
      keep_plans();
      drive_trigger();
      if (pre_verdict_req.valid && model.sampler.last_due_in_two(
              int'(model.comp)
          ) && model.rst_chain[1]) begin
        req = pre_verdict_req;
        pre_verdict_req = '0;
      end else if (verdict_req.valid && verdict_next()) begin
        req = verdict_req;
        verdict_req = '0;
        verdict_hits++;
      end else if (bus_plan.size() > 0) begin
        req = bus_plan.pop_front();
      end else if (traffic_on) begin
        req = random_req();
      end else begin
        req = '0;
      end
      drv.check_rule = (rst_low_left == 0 && rst_quiet_left == 0);
      drv.drive_cycle(req, rsp);
      cyc++;
      in.rst_n = mid.rst_n;
      in.req_valid = req.valid;
      in.req_write = req.write;
      in.req_addr = req.addr;
      in.req_wdata = req.wdata;
      in.req_wstrb = req.wstrb;
      in.miso = mid.miso;
      in.trig = mid.trig;
      if (in.rst_n !== 1'b1) begin
        // The asynchronous reset reached every flop inside the cycle.
        model.reset();
        sensor.abort_all();
        history.delete();
        snap_known = 1'b1;
        snap_expect = '0;
        last_cs_rise_known = 1'b0;
      end
      model.eval(in);
      // The command word the coming frame carries: TX_CMD of the accept.
      if (model.accept && sensor.plans.size() > 0) begin
        tx_expected(sensor.plans[0], model.tx_cmd);
        note_timing(sensor.plans[0]);
      end
      if (cyc >= trace_from && cyc <= trace_to) trace(in, rsp);
      // Cycle 1 ends with the first edge, which applies the reset.
      if (cyc > 1) compare(rsp);
      judge_frames();
      check_torn(rsp);
      cover_cycle(in);
      model.step(in);
      last_req = req;
      last_rsp = rsp;
      schedule_reset();
    endtask

    // The cycle about to run presents a frame's last bit (c_L).
    function bit verdict_next();
      return model.sampler.last_due(int'(model.comp)) && model.rst_chain[1];
    endfunction

    // One request and its response (other traffic waits).
    task automatic access (input reg_req_t req, output reg_rsp_t rsp);
      bus_plan.push_back(req);
      while (bus_plan.size() > 0) tick();
      tick();
      rsp = last_rsp;
    endtask

    task automatic read_reg(input logic [11:0] addr, output word_t value);
      reg_rsp_t rsp;
      access (rd(addr), rsp);
      report.check(rsp.valid === 1'b1 && rsp.error === 1'b0, $sformatf(
                   "%s cycle %0d: read of 0x%03h: no good response", test_name, cyc, addr));
      value = rsp.rdata;
    endtask

    task automatic expect_error(input reg_req_t req, input string what);
      reg_rsp_t rsp;
      access (req, rsp);
      report.check(rsp.valid === 1'b1 && rsp.error === 1'b1, $sformatf(
                   "%s cycle %0d: %s 0x%03h: an error was due", test_name, cyc, what, req.addr));
    endtask

    task automatic run(int unsigned cycles);
      for (int unsigned idx = 0; idx < cycles; idx++) tick();
    endtask

    // Runs until the bus plan is empty.
    task automatic drain_bus();
      while (bus_plan.size() > 0) tick();
    endtask

    function void trace(block_in_t in, reg_rsp_t rsp);
      $display(
          "TRACE %0d rst=%b req=%b%b %03h %08h | sck=%b cs=%b mosi=%b miso=%b trig=%b irq=%b lf=%b rv=%b | model st=%0d cnt=%0d j=%0d P=%0d k=%0d sck=%b cs=%b mosi=%b acc=%b rdy=%b pres=%b bit=%b last=%b rv=%b | rsp %b%b %h model %b%b %h",
          cyc, in.rst_n, in.req_valid, in.req_write, in.req_addr, in.req_wdata, mid.sck, mid.cs_n,
          mid.mosi, mid.miso, mid.trig, mid.irq, mid.link_fault, mid.res_valid, model.timing.state,
          model.timing.cnt, model.timing.period_idx, model.sampler.periods,
          model.sampler.sample_idx, model.timing.sck, model.timing.cs_n, model.tx.mosi,
          model.accept, model.ready, model.sampler.presented, model.sampler.bit_value,
          model.sampler.last, model.res_valid, rsp.valid, rsp.error, rsp.rdata, model.rsp_valid,
          model.rsp_error, model.rsp_rdata);
    endfunction

    // ------------------------------------------------------------------
    // Scoreboard: every pin and the bus response against the model
    // ------------------------------------------------------------------
    function void compare(reg_rsp_t rsp);
      bit bad;
      bit timing_bad;
      result_t want_res;
      want_res = model.latest;
      timing_bad = mid.sck !== model.timing.sck || mid.cs_n !== model.timing.cs_n ||
          mid.mosi !== model.tx.mosi;
      bad = timing_bad || mid.irq !== model.irq || mid.link_fault !== model.check.link ||
          mid.res_valid !== model.res_valid || mid.res !== snslink_pkg::result_t'(want_res) ||
          rsp.valid !== model.rsp_valid;
      if (model.rsp_valid) bad |= rsp.error !== model.rsp_error || rsp.rdata !== model.rsp_rdata;
      report.checks += 8;
      cycles_compared++;
      if (timing_bad) timing_pin_mismatches++;
      if (bad) begin
        pin_mismatch_cycles++;
        report.error($sformatf(
                     "%s cycle %0d: sck %b cs_n %b mosi %b irq %b link %b res_valid %b rsp %b/%b/%h res %h; model sck %b cs_n %b mosi %b irq %b link %b res_valid %b rsp %b/%b/%h res %h (request before: %b%b %03h)",
                     test_name,
                     cyc,
                     mid.sck,
                     mid.cs_n,
                     mid.mosi,
                     mid.irq,
                     mid.link_fault,
                     mid.res_valid,
                     rsp.valid,
                     rsp.error,
                     rsp.rdata,
                     mid.res,
                     model.timing.sck,
                     model.timing.cs_n,
                     model.tx.mosi,
                     model.irq,
                     model.check.link,
                     model.res_valid,
                     model.rsp_valid,
                     model.rsp_error,
                     model.rsp_rdata,
                     want_res,
                     last_req.valid,
                     last_req.write,
                     last_req.addr
                     ));
      end
      if (model.rsp_valid && model.rsp_error && last_req.write && block_model::is_locked(
              {last_req.addr[11:2], 2'b00}
          ) && rsp.error === 1'b1) begin
        locked_errors_seen++;
      end
    endfunction

    // ------------------------------------------------------------------
    // Per frame: the verdict's cycle, the result against the sensor's
    // intent, the frame's timing on the pins against the formulas
    // ------------------------------------------------------------------
    function void judge_frames();
      while (sensor.closed.size() > 0) time_frame(sensor.closed.pop_front());
      if (mid.res_valid === 1'b1 && cyc > 1) begin
        frame_plan plan;
        if (sensor.started.size() == 0) begin
          report.error($sformatf("%s cycle %0d: res_valid_o with no frame started", test_name, cyc
                       ));
          return;
        end
        plan = sensor.started.pop_front();
        history[mid.res.count] = mid.res;
        judge_result(plan);
      end
    endfunction

    // The verdict must be out in c_L + 1, c_L = S_(P-1) + D + 2, with
    // S_(P-1) the last sampling edge the sensor saw on SCK.
    function void judge_result(frame_plan plan);
      longint unsigned last_sample_edge;
      bit found;
      flags_t flags;
      if (plan.orphan) begin
        judge_orphan(plan);
        return;
      end
      frames_judged++;
      found = 1'b0;
      last_sample_edge = 0;
      // The block's sampling edges: leading (SCK leaves CPOL) with CPHA 0,
      // trailing with CPHA 1, from the registers of the frame.
      foreach (plan.edge_cycles[idx]) begin
        if ((plan.edge_level[idx] != plan.cpol_reg) != plan.cpha_reg) begin
          last_sample_edge = plan.edge_cycles[idx];
          found = 1'b1;
        end
      end
      if (!found) begin
        report.error($sformatf("%s cycle %0d: a result with no sampling edge on SCK", test_name, cyc
                     ));
      end else if (cyc == last_sample_edge + longint'(plan.comp) + 3) begin
        verdict_on_time++;
      end else begin
        verdict_late++;
        report.error($sformatf(
                     "%s cycle %0d: res_valid_o; the last sampling edge was in cycle %0d, so c_L + 1 = %0d",
                     test_name,
                     cyc,
                     last_sample_edge,
                     last_sample_edge + longint'(plan.comp) + 3
                     ));
      end
      report.check(found && cyc == last_sample_edge + longint'(plan.comp) + 3, "verdict cycle");
      flags = flags_t'(mid.res.flags);
      for (int idx = 0; idx < 7; idx++) if (flags[idx]) cov_flag[idx]++;
      if (plan.fault == FAULT_NONE || plan.fault == FAULT_WARN) begin
        bit good;
        clean_frames++;
        good = flags.ok && !flags.crc_err && !flags.timeout && !flags.stuck_hi &&
            !flags.stuck_lo && !flags.sens_err && flags.sens_warn == plan.want_sens_warn;
        if (!good) clean_flagged++;
        report.check(good, $sformatf(
                     "%s cycle %0d: clean frame %0d (%s) reported flags %b",
                     test_name,
                     cyc,
                     plan.id,
                     plan.fault.name(),
                     flags
                     ));
        report.check_equal($sformatf(
                           "%s cycle %0d: data of clean frame %0d", test_name, cyc, plan.id),
                           mid.res.data, plan.data);
        report.check_equal($sformatf("%s cycle %0d: CRC of clean frame %0d", test_name, cyc, plan.id
                           ), 64'(mid.res.crc), 64'(plan.crc));
      end else if (plan.fault != FAULT_MISALIGNED) begin
        bit flagged;
        fault_frames[plan.fault]++;
        flagged = !flags.ok && (!plan.want_crc_err || flags.crc_err) &&
            (!plan.want_timeout || flags.timeout) && (!plan.want_stuck_hi || flags.stuck_hi) &&
            (!plan.want_stuck_lo || flags.stuck_lo) && (!plan.want_sens_err || flags.sens_err);
        if (flagged) fault_flagged[plan.fault]++;
        report.check(flagged, $sformatf(
                     "%s cycle %0d: corrupted frame %0d (%s) reported flags %b (wanted crc %0d timeout %0d stuck %0d%0d sens_err %0d)",
                     test_name,
                     cyc,
                     plan.id,
                     plan.fault.name(),
                     flags,
                     plan.want_crc_err,
                     plan.want_timeout,
                     plan.want_stuck_hi,
                     plan.want_stuck_lo,
                     plan.want_sens_err
                     ));
      end else begin
        fault_frames[plan.fault]++;
      end
      // The command word and its CRC as the sensor received them.
      if (plan.mosi_expected.size() > 0 && plan.fault != FAULT_MISALIGNED) begin
        bit equal;
        equal = plan.mosi_bits.size() >= plan.mosi_expected.size();
        foreach (plan.mosi_expected[idx]) begin
          if (idx < plan.mosi_bits.size() && plan.mosi_bits[idx] != plan.mosi_expected[idx]) begin
            equal = 1'b0;
          end
        end
        mosi_frames_checked++;
        report.check(equal, $sformatf(
                     "%s cycle %0d: frame %0d: the sensor received the command %p, expected %p",
                     test_name,
                     cyc,
                     plan.id,
                     plan.mosi_bits,
                     plan.mosi_expected
                     ));
      end
    endfunction

    // A frame whose last sample an upset made unreachable (Architecture,
    // The last bit): it ends with a timeout verdict in the first cycle in
    // which the timing generator is ready (the last GAP cycle, CS high
    // since cs_rise: cs_rise + GP - 1, or IDLE after it) and no sample
    // strobe is on its way (the strobe of the last sampling edge S left the
    // line's presenting tap D + 1 in S + D + 2, so from S + D + 3); the
    // verdict shows one cycle later. Flags: timeout alone, DATA 0; its
    // CRC is the CRC register as it stands: over the covered bits the frame
    // took (every sampling edge on SCK gave a sample; without start-bit
    // mode sample j is data bit j; in start-bit mode before a start bit
    // none), computed here by the sensor's division form.
    function void judge_orphan(frame_plan plan);
      longint unsigned last_sample_edge;
      longint unsigned ready_cycle;
      longint unsigned empty_cycle;
      longint unsigned want_cycle;
      int unsigned taken;
      bit message[$];
      bit found;
      flags_t flags;
      flags_t want_flags;
      orphans_judged++;
      found = 1'b0;
      last_sample_edge = 0;
      taken = 0;
      foreach (plan.edge_cycles[idx]) begin
        if ((plan.edge_level[idx] != plan.cpol_reg) != plan.cpha_reg) begin
          last_sample_edge = plan.edge_cycles[idx];
          found = 1'b1;
          taken++;
        end
      end
      if (!plan.start_en_reg) begin
        for (int unsigned idx = 0; idx < taken && idx < int'(cfg.rx_len); idx++) begin
          int unsigned pos;
          pos = int'(cfg.rx_len) - 1 - idx;
          if (idx >= cfg.crc_skip && !cfg.in_field(pos)) message.push_back(plan.data[pos]);
        end
      end
      report.check_equal($sformatf(
                         "%s cycle %0d: CRC of orphan frame %0d (%0d samples, %0d covered)",
                         test_name,
                         cyc,
                         plan.id,
                         taken,
                         message.size()
                         ), 64'(mid.res.crc), 64'(crc_by_division(cfg.rx_params(), message)));
      ready_cycle = plan.cs_rise_cycle + longint'(plan.gap) - 1;
      empty_cycle = last_sample_edge + longint'(plan.comp) + 3;
      want_cycle  = ((ready_cycle > empty_cycle) ? ready_cycle : empty_cycle) + 1;
      $display(
          "ORPHAN %s cycle %0d: frame %0d ended by the orphan rule, verdict due in cycle %0d, %0d samples taken, %0d covered bits, crc %h",
          test_name, cyc, plan.id, want_cycle, taken, message.size(), mid.res.crc);
      report.check(found && plan.closed, $sformatf(
                   "%s cycle %0d: orphan frame %0d: no sampling edge or CS still low",
                   test_name,
                   cyc,
                   plan.id
                   ));
      if (found && plan.closed && cyc == want_cycle) orphans_on_time++;
      report.check(found && plan.closed && cyc == want_cycle, $sformatf(
                   "%s cycle %0d: orphan frame %0d: verdict expected in cycle %0d (CS high %0d, GP %0d, last sampling edge %0d, D %0d)",
                   test_name,
                   cyc,
                   plan.id,
                   want_cycle,
                   plan.cs_rise_cycle,
                   plan.gap,
                   last_sample_edge,
                   plan.comp
                   ));
      flags = flags_t'(mid.res.flags);
      want_flags = '0;
      want_flags.timeout = 1'b1;
      report.check_equal($sformatf(
                         "%s cycle %0d: flags of orphan frame %0d", test_name, cyc, plan.id),
                         64'(flags), 64'(want_flags));
      report.check_equal($sformatf("%s cycle %0d: data of orphan frame %0d", test_name, cyc, plan.id
                         ), mid.res.data, 64'd0);
    endfunction

    // The registers the coming frame runs with (they are locked from here
    // to its last bit), as the bench wrote them.
    function void note_timing(frame_plan plan);
      plan.half = int'(model.sck_div) + 2;
      plan.setup = int'(model.cs_setup) + 1;
      plan.hold = int'(model.cs_hold) + 1;
      plan.gap = int'(model.cs_gap) + 1;
      plan.comp = int'(model.comp);
      plan.cpha_reg = model.cpha();
      plan.cpol_reg = model.cpol();
      plan.start_en_reg = model.start_en();
    endfunction

    // Setup, every half period, hold and gap on the pins, against the
    // Architecture's formulas (the frame's own configuration).
    function void time_frame(frame_plan plan);
      int unsigned edges;
      bit ok;
      string why;
      ok = 1'b1;
      why = "";
      edges = plan.edge_cycles.size();
      frames_timed++;
      frames_timed_mode[{plan.cpol_reg, plan.cpha_reg}]++;
      if (plan.start_en_reg) frames_timed_start++;
      if (edges == 0 || edges % 2 != 0) begin
        ok  = 1'b0;
        why = $sformatf("%0d SCK edges", edges);
      end else begin
        if (plan.edge_cycles[0] - plan.cs_fall_cycle != longint'(plan.setup)) begin
          ok  = 1'b0;
          why = $sformatf("setup %0d", plan.edge_cycles[0] - plan.cs_fall_cycle);
        end
        for (int unsigned idx = 1; idx < edges; idx++) begin
          if (plan.edge_cycles[idx] - plan.edge_cycles[idx-1] != longint'(plan.half)) begin
            ok = 1'b0;
            why = $sformatf("edge %0d after %0d clocks", idx,
                            plan.edge_cycles[idx] - plan.edge_cycles[idx-1]);
          end
        end
        if (plan.cs_rise_cycle - plan.edge_cycles[edges-1] != longint'(plan.hold)) begin
          ok  = 1'b0;
          why = $sformatf("hold %0d", plan.cs_rise_cycle - plan.edge_cycles[edges-1]);
        end
        if (plan.want_periods != 0 && edges != 2 * plan.want_periods) begin
          ok  = 1'b0;
          why = $sformatf("%0d periods, %0d expected", edges / 2, plan.want_periods);
        end
      end
      if (last_cs_rise_known) begin
        gaps_checked++;
        if (plan.cs_fall_cycle - last_cs_rise < longint'(last_gap)) begin
          ok  = 1'b0;
          why = $sformatf("gap %0d", plan.cs_fall_cycle - last_cs_rise);
        end
      end
      last_cs_rise = plan.cs_rise_cycle;
      last_cs_rise_known = 1'b1;
      last_gap = plan.gap;
      if (!ok) timing_errors++;
      report.check(ok, $sformatf(
                   "%s cycle %0d: frame %0d timing: %s (H %0d SU %0d HO %0d)",
                   test_name,
                   cyc,
                   plan.id,
                   why,
                   plan.half,
                   plan.setup,
                   plan.hold
                   ));
    endfunction

    // ------------------------------------------------------------------
    // Never torn: after a RES_STAT read, the data words read up to the
    // next RES_STAT read belong to the frame RES_STAT named.
    // ------------------------------------------------------------------
    function void check_torn(reg_rsp_t rsp);
      logic [11:0] word;
      if (!last_req.valid || last_req.write || rsp.valid !== 1'b1 || rsp.error === 1'b1) return;
      word = {last_req.addr[11:2], 2'b00};
      if (word == A_RES_STAT) begin
        logic [15:0] count;
        count = rsp.rdata[15:0];
        snapshot_sets++;
        // COUNT wraps from 0xFFFF to 0 (Registers): a count of 0 is "no
        // frame yet" only when no result of that count was seen.
        if (history.exists(count)) begin
          snap_expect = history[count];
          snap_known  = 1'b1;
          report.check_equal($sformatf(
                             "%s cycle %0d: RES_STAT flags of frame %0d", test_name, cyc, count),
                             64'(rsp.rdata[23:17]), 64'(res_stat_flags(history[count])));
        end else if (count == 16'd0) begin
          snap_expect = '0;
          snap_known  = 1'b1;
        end else begin
          snap_known = 1'b0;
        end
      end else if (snap_known && word inside {A_RES_DATA_LO, A_RES_DATA_HI, A_RES_CRC}) begin
        word_t want;
        case (word)
          A_RES_DATA_LO: want = snap_expect.data[31:0];
          A_RES_DATA_HI: want = snap_expect.data[63:32];
          // RES_CRC: the CRC and, in 31:16, the COUNT of the snapshot.
          default: want = {snap_expect.count, snap_expect.crc};
        endcase
        torn_words_checked++;
        report.check_equal(
            $sformatf(
            "%s cycle %0d: word 0x%03h of frame %0d", test_name, cyc, word, snap_expect.count),
            64'(rsp.rdata), 64'(want));
      end
    endfunction

    static function logic [6:0] res_stat_flags(result_t res);
      return {
        res.flags.sens_warn,
        res.flags.sens_err,
        res.flags.stuck_lo,
        res.flags.stuck_hi,
        res.flags.timeout,
        res.flags.crc_err,
        res.flags.ok
      };
    endfunction

    // ------------------------------------------------------------------
    // Cover points (from the bench's view of the cycle)
    // ------------------------------------------------------------------
    function void cover_cycle(block_in_t in);
      if (model.accept) begin
        cov_mode[{model.cpol(), model.cpha()}]++;
        if (model.half() == 2) cov_h2++;
        if (model.rx_len == 7'd8) cov_n8++;
        if (model.rx_len == 7'd64) cov_n64++;
        if (model.comp == 5'd0) cov_comp0++;
        if (model.comp == 5'd31) cov_comp31++;
        if (model.tx_len == 6'd0) cov_nt0++;
        if (model.tx_len == 6'd32 && model.txcrc_en()) cov_nt32_txcrc++;
        if (model.crc_en() && int'(model.crc_pos) == int'(model.rx_len) - int'(model.crc_width)) begin
          cov_pos_first++;
        end
        if (model.crc_en() && model.crc_pos == 6'd0) cov_pos_last++;
        if (model.sampler.active) cov_accept_in_last_bit++;
        if (model.timing.state == ST_GAP && model.tick) cov_tick_last_gap++;
      end
      if (model.sampler.found_now && model.sampler.sample_idx == 1) cov_start_k1++;
      if (model.sampler.found_now && model.sampler.sample_idx == int'(model.start_tmo)) begin
        cov_start_klast++;
      end
      if (model.check.verdict && model.sampler.timeout) cov_timeout++;
      if (model.check.verdict && !model.check.flags.ok &&
          model.check.err_cnt + 1 == int'(model.err_thr)) begin
        cov_thr_reached++;
      end
      if (model.link_clr && model.check.link) cov_link_cleared++;
      if (model.miss) begin
        if (model.start_cmd_q) cov_miss_src[0]++;
        if (model.tick) cov_miss_src[1]++;
        if (model.trig_src == 2'd2 && model.trig_sync_q[1] && !model.trig_prev_q) cov_miss_src[2]++;
      end
      if (model.snap_read && model.check.verdict) cov_snap_in_verdict++;
      if (model.sampler.orphan) begin
        report.check(upset_armed, $sformatf(
                     "%s cycle %0d: the model ended a frame by the orphan rule without an upset",
                     test_name,
                     cyc
                     ));
        upset_armed = 1'b0;
      end
      if (model.miss && in.req_valid && in.req_write && {in.req_addr[11:2], 2'b00} == A_MISS_CNT &&
          !model.bus_error) begin
        cov_miss_write++;
      end
      if (in.req_valid && in.req_write && block_model::is_locked(
              {in.req_addr[11:2], 2'b00}
          ) && model.bus_error) begin
        cov_locked_error++;
      end
    endfunction

    // ------------------------------------------------------------------
    // Reset in operation: rst_ni falls and rises between edges, away from
    // them (asynchronous assertion).
    // ------------------------------------------------------------------
    function void request_reset(int unsigned low_cycles);
      rst_low_left = low_cycles;
      if (model.timing.state != ST_IDLE || model.sampler.active) begin
        resets_in_frame++;
        cov_reset_in_frame++;
      end
      fork
        begin
          #3;
          vif.rst_n = 1'b0;
        end
      join_none
      resets++;
    endfunction

    function void schedule_reset();
      if (rst_low_left > 0) begin
        rst_low_left--;
        if (rst_low_left == 0) begin
          fork
            begin
              #3;
              vif.rst_n = 1'b1;
            end
          join_none
          rst_quiet_left = 4;
        end
      end else if (rst_quiet_left > 0) begin
        rst_quiet_left--;
        if (rst_quiet_left == 0) drv.reset_seen();
      end
    endfunction

    task automatic do_reset(int unsigned low_cycles);
      request_reset(low_cycles);
      while (rst_low_left > 0 || rst_quiet_left > 0) tick();
    endtask

    // ------------------------------------------------------------------
    // Trigger pin: random pulses (an event only in external mode)
    // ------------------------------------------------------------------
    function void drive_trigger();
      if (!trig_random) return;
      if (trig_left == 0) begin
        trig_level = !trig_level;
        if (trig_level) trig_left = $urandom_range(1, 6);
        else trig_left = $urandom_range(1, cfg.frame_clocks() + 20);
        fork
          begin
            #2;
            vif.trig = trig_level;
          end
        join_none
      end else begin
        trig_left--;
      end
    endfunction

    task automatic pulse_trigger(int unsigned high_cycles);
      fork
        begin
          #2;
          vif.trig = 1'b1;
        end
      join_none
      run(high_cycles);
      fork
        begin
          #2;
          vif.trig = 1'b0;
        end
      join_none
      tick();
    endtask

    // ------------------------------------------------------------------
    // Random bus traffic of the run phase
    // ------------------------------------------------------------------
    function logic [3:0] pick_strobe();
      case ($urandom_range(
          0, 9
      ))
        0: return 4'($urandom_range(0, 15));
        default: return 4'hF;
      endcase
    endfunction

    function reg_req_t random_req();
      int unsigned roll;
      roll = $urandom_range(0, 999);
      if (roll < rate_snapshot) begin
        // RES_STAT, then the data words with random gaps (frames may end
        // in between).
        bus_plan.push_back(rd(A_RES_STAT));
        repeat ($urandom_range(0, 3)) bus_plan.push_back('0);
        bus_plan.push_back(rd(A_RES_DATA_LO));
        repeat ($urandom_range(0, 30)) bus_plan.push_back('0);
        bus_plan.push_back(rd(A_RES_DATA_HI));
        if (1'($urandom_range(0, 1))) bus_plan.push_back(rd(A_RES_CRC));
        return '0;
      end
      roll -= rate_snapshot;
      if (roll < rate_random) begin
        return rd(12'($urandom_range(0, 40) * 4 + $urandom_range(0, 3)));
      end
      roll -= rate_random;
      if (roll < rate_w1c) begin
        word_t clear;
        clear = $urandom() & 32'h1FF;
        return wr(A_STATUS, clear, pick_strobe());
      end
      roll -= rate_w1c;
      if (roll < rate_locked) begin
        // A locked register written with its own value: a bus error while
        // busy, no change otherwise.
        logic [11:0] word;
        word = 12'(($urandom_range(0, 16) + 8) * 4);
        if (word > A_ERR_THR) word = A_ERR_THR;
        if (word == A_TX_CMD) word = A_FORMAT;
        return wr(word, model.read_value(word), 4'hF);
      end
      roll -= rate_locked;
      if (roll < rate_start) begin
        // Some single shots aimed at the last-bit cycle of the frame.
        if (!pre_verdict_req.valid && $urandom_range(0, 2) == 0) begin
          pre_verdict_req = wr(A_CMD, 32'h1);
          return '0;
        end
        return wr(A_CMD, 32'h1);
      end
      roll -= rate_start;
      if (roll < 3) return wr(A_IRQ_EN, $urandom() & 32'h1FF, pick_strobe());
      if (roll < 4) return wr(A_TX_CMD, $urandom(), pick_strobe());
      if (roll < 5)
        return wr(A_MISS_CNT, $urandom_range(0, 3) == 0 ? 32'hFFFE : $urandom(), pick_strobe());
      if (roll < 6) return rd(12'($urandom_range(26, 1023) * 4));
      return '0;
    endfunction

    // ------------------------------------------------------------------
    // Frame plans: what the sensor answers, for the configuration in use
    // ------------------------------------------------------------------
    function fault_e pick_fault();
      int unsigned roll;
      for (int attempt = 0; attempt < 20; attempt++) begin
        roll = $urandom_range(0, 99);
        if (roll < 50) return FAULT_NONE;
        if (roll < 55 && cfg.warn_mask != 0) return FAULT_WARN;
        if (roll >= 55 && roll < 70 && cfg.crc_en) return FAULT_FLIP;
        if (roll >= 70 && roll < 76 && (cfg.start_en || cfg.stuck_en)) return FAULT_STUCK;
        if (roll >= 76 && roll < 80 && (cfg.start_en || cfg.stuck_en)) return FAULT_SILENT;
        if (roll >= 80 && roll < 85 && cfg.start_en) return FAULT_NO_START;
        if (roll >= 85 && roll < 90 && cfg.start_en) return FAULT_LATE_START;
        if (roll >= 90 && roll < 97 && cfg.err_mask != 0) return FAULT_SENS_ERR;
        if (roll >= 97) return FAULT_MISALIGNED;
      end
      return FAULT_NONE;
    endfunction

    function void keep_plans();
      while (sensor.plans.size() < 2) sensor.plans.push_back(make_plan(pick_fault()));
    endfunction

    // The covered bits of a frame word in arrival order.
    function void message_of(logic [63:0] data, ref bit message[$]);
      message.delete();
      for (int unsigned idx = 0; idx < cfg.rx_len; idx++) begin
        int unsigned pos;
        pos = int'(cfg.rx_len) - 1 - idx;
        if (idx >= cfg.crc_skip && !cfg.in_field(pos)) message.push_back(data[pos]);
      end
    endfunction

    // The sensor's own CRC (the division form) inserted into the field.
    function void insert_crc(frame_plan plan);
      bit message[$];
      crc_word_t value;
      crc_word_t field;
      message_of(plan.data, message);
      value = crc_by_division(cfg.rx_params(), message);
      plan.crc = value;
      field = cfg.field_lsb ? reflect(value, int'(cfg.width)) : value;
      for (int idx = 0; idx < int'(cfg.width); idx++) plan.data[int'(cfg.crc_pos)+idx] = field[idx];
    endfunction

    function frame_plan make_plan(fault_e fault);
      frame_plan plan;
      int unsigned n;
      int unsigned window;
      logic [63:0] in_frame;
      n = int'(cfg.rx_len);
      window = int'(cfg.start_tmo) + 1;
      in_frame = (n >= 64) ? '1 : ((64'd1 << n) - 64'd1);
      plan = new();
      plan.id = ++plan_ids;
      plan.fault = fault;
      plan.answer = ANSWER_NORMAL;
      plan.cpol = cfg.cpol;
      plan.cpha = cfg.cpha;
      plan.delay = cfg.sensor_delay;
      plan.want_periods = 0;
      // A clean frame word: error and warning bits inactive, never all
      // ones or all zeros when the stuck check is on.
      for (int attempt = 0; attempt < 50; attempt++) begin
        plan.data = {$urandom(), $urandom()} & in_frame;
        for (int pos = 0; pos < int'(n); pos++) begin
          if (cfg.err_mask[pos]) plan.data[pos] = !cfg.err_pol;
          if (cfg.warn_mask[pos]) plan.data[pos] = !cfg.warn_pol;
        end
        if (fault == FAULT_WARN) begin
          int unsigned pos;
          do pos = $urandom_range(0, n - 1); while (!cfg.warn_mask[pos]);
          plan.data[pos] = cfg.warn_pol;
        end
        if (fault == FAULT_SENS_ERR) begin
          int unsigned pos;
          do pos = $urandom_range(0, n - 1); while (!cfg.err_mask[pos]);
          plan.data[pos] = cfg.err_pol;
        end
        insert_crc(plan);
        if (!cfg.stuck_en || (plan.data != in_frame && plan.data != '0)) break;
      end
      plan.want_ok = fault == FAULT_NONE || fault == FAULT_WARN;
      plan.want_sens_warn = fault == FAULT_WARN;
      plan.want_sens_err = fault == FAULT_SENS_ERR;
      if (fault == FAULT_FLIP) flip_bits(plan);
      build_stream(plan);
      case (fault)
        FAULT_STUCK: begin
          plan.answer = 1'($urandom_range(0, 1)) ? ANSWER_STUCK_1 : ANSWER_STUCK_0;
          if (cfg.start_en) plan.want_timeout = 1'b1;
          else if (plan.answer == ANSWER_STUCK_1) plan.want_stuck_hi = 1'b1;
          else plan.want_stuck_lo = 1'b1;
        end
        FAULT_SILENT: begin
          plan.answer = ANSWER_SILENT;
          if (cfg.start_en) plan.want_timeout = 1'b1;
          else if (cfg.idle_level) plan.want_stuck_hi = 1'b1;
          else plan.want_stuck_lo = 1'b1;
        end
        FAULT_NO_START, FAULT_LATE_START: plan.want_timeout = 1'b1;
        FAULT_MISALIGNED: begin
          // The sensor in the wrong SPI mode, or its delay one clock or
          // more outside the window of this COMP.
          if ($urandom_range(0, 2) == 0) begin
            plan.cpha = !cfg.cpha;
          end else if ($urandom_range(0, 1) == 0) begin
            plan.cpol = !cfg.cpol;
          end else begin
            int lowest, highest;
            cfg.delay_window(int'(cfg.comp), lowest, highest);
            if (lowest > 0 && 1'($urandom_range(0, 1))) plan.delay = lowest - 1;
            else plan.delay = highest + 1;
          end
          plan.want_periods = 0;
        end
        default: ;
      endcase
      if (plan.want_timeout) plan.want_periods = window + n;
      return plan;
    endfunction

    static function void toggle(frame_plan plan, int unsigned pos);
      plan.data[pos] = !plan.data[pos];
    endfunction

    // One bit, or a burst of up to W message bits, or bits of the field:
    // each is an error the CRC always finds.
    function void flip_bits(frame_plan plan);
      int unsigned covered_pos[$];
      int unsigned n;
      n = int'(cfg.rx_len);
      for (int unsigned idx = 0; idx < n; idx++) begin
        int unsigned pos;
        pos = n - 1 - idx;
        if (idx >= cfg.crc_skip && !cfg.in_field(pos)) covered_pos.push_back(pos);
      end
      plan.want_crc_err = 1'b1;
      plan.want_ok = 1'b0;
      case ($urandom_range(
          0, 3
      ))
        0, 1: begin
          int unsigned pick;
          pick = $urandom_range(0, covered_pos.size() + int'(cfg.width) - 1);
          if (pick < covered_pos.size()) toggle(plan, covered_pos[pick]);
          else toggle(plan, int'(cfg.crc_pos) + int'(pick - covered_pos.size()));
        end
        2: begin
          if (covered_pos.size() >= 2) begin
            int unsigned length;
            int unsigned first;
            length = $urandom_range(
                2, (covered_pos.size() < int'(cfg.width)) ? covered_pos.size() : int'(cfg.width));
            first = $urandom_range(0, covered_pos.size() - length);
            toggle(plan, covered_pos[first]);
            toggle(plan, covered_pos[first+length-1]);
            for (int unsigned idx = first + 1; idx + 1 < first + length; idx++) begin
              if (1'($urandom_range(0, 1))) toggle(plan, covered_pos[idx]);
            end
          end else begin
            toggle(plan, int'(cfg.crc_pos));
          end
        end
        default: begin
          crc_word_t pattern;
          do pattern = crc_word_t'($urandom()) & width_mask(int'(cfg.width)); while (pattern == 0);
          for (int idx = 0; idx < int'(cfg.width); idx++) begin
            if (pattern[idx]) toggle(plan, int'(cfg.crc_pos) + idx);
          end
        end
      endcase
    endfunction

    // The bits the sensor puts on MISO, one per launch edge.
    function void build_stream(frame_plan plan);
      int unsigned n;
      int unsigned window;
      n = int'(cfg.rx_len);
      window = int'(cfg.start_tmo) + 1;
      plan.stream.delete();
      if (cfg.start_en) begin
        int unsigned lead;
        int unsigned ack;
        int unsigned start_k;
        bit no_start;
        no_start = plan.fault == FAULT_NO_START || window < 2;
        if (plan.fault == FAULT_LATE_START) start_k = window + $urandom_range(0, 4);
        else if (window >= 2) start_k = $urandom_range(1, window - 1);
        else start_k = 1;
        if ($urandom_range(0, 3) == 0) start_k = (window >= 2) ? window - 1 : 1;
        if ($urandom_range(0, 3) == 0 && window >= 2) start_k = 1;
        if (plan.fault == FAULT_LATE_START) start_k = window + $urandom_range(0, 4);
        lead = $urandom_range(0, start_k - 1);
        ack  = start_k - lead;
        for (int unsigned idx = 0; idx < lead; idx++) plan.stream.push_back(sensor.idle_level);
        for (int unsigned idx = 0; idx < ack; idx++) plan.stream.push_back(!cfg.start_pol);
        if (no_start) begin
          for (int unsigned idx = start_k; idx < window + n + 4; idx++) begin
            plan.stream.push_back(!cfg.start_pol);
          end
          // A window of one sample never finds a start bit: every frame
          // times out, whatever else the plan meant to do to it.
          plan.want_timeout = 1'b1;
          plan.want_ok = 1'b0;
          plan.want_crc_err = 1'b0;
          plan.want_sens_err = 1'b0;
          plan.want_sens_warn = 1'b0;
          if (plan.fault != FAULT_MISALIGNED) plan.fault = FAULT_NO_START;
        end else begin
          plan.stream.push_back(cfg.start_pol);
          if (plan.fault == FAULT_LATE_START) begin
            plan.want_timeout = 1'b1;
            plan.want_ok = 1'b0;
          end else begin
            plan.want_periods = start_k + 1 + n;
          end
        end
      end else begin
        plan.want_periods = n;
      end
      for (int idx = int'(n) - 1; idx >= 0; idx--) plan.stream.push_back(plan.data[idx]);
    endfunction

    // The command word and its CRC, from the sensor's own CRC, when the
    // frame has the periods to carry all of it.
    function void tx_expected(frame_plan plan, word_t cmd);
      bit message[$];
      crc_word_t value;
      int unsigned length;
      plan.mosi_expected.delete();
      if (cfg.tx_len == 0) return;
      for (int idx = int'(cfg.tx_len) - 1; idx >= 0; idx--) message.push_back(cmd[idx]);
      foreach (message[idx]) plan.mosi_expected.push_back(message[idx]);
      if (cfg.txcrc_en) begin
        value = crc_by_division(cfg.tx_params(), message);
        for (int idx = 0; idx < int'(cfg.txwidth); idx++) begin
          plan.mosi_expected.push_back(
              cfg.txfield_lsb ? value[idx] : value[int'(cfg.txwidth)-1-idx]);
        end
      end
      length = plan.mosi_expected.size();
      if (plan.want_periods == 0 || length > plan.want_periods) plan.mosi_expected.delete();
    endfunction

    // ------------------------------------------------------------------
    // Configuration: stop the triggers, wait for the block to be ready,
    // write every frame register, restart
    // ------------------------------------------------------------------
    task automatic wait_idle();
      int unsigned guard;
      guard = 0;
      while (model.busy || model.timing.state != ST_IDLE || bus_plan.size() > 0) begin
        tick();
        guard++;
        if (guard > 400000) begin
          report.error($sformatf("%s: the block did not become idle", test_name));
          return;
        end
      end
    endtask

    task automatic stop_triggers();
      bus_plan.push_back(wr(A_CTRL, {29'b0, cfg.trig_src, 1'b0}));
      trig_random = 1'b0;
      fork
        begin
          #2;
          vif.trig = 1'b0;
        end
      join_none
      drain_bus();
      // A trigger accepted in the last cycles still runs its frame.
      run(4);
      wait_idle();
      // +settle=N: extra idle cycles before a configuration (diagnosis).
      run(settle_cycles);
    endtask

    task automatic write_config();
      word_t value;
      sensor.idle_level = cfg.idle_level;
      sensor.plans.delete();
      bus_plan.push_back(wr(
                         A_FORMAT,
                         {
                           23'b0,
                           cfg.warn_pol,
                           cfg.err_pol,
                           cfg.stuck_en,
                           cfg.txcrc_en,
                           cfg.crc_en,
                           cfg.start_pol,
                           cfg.start_en,
                           cfg.cpha,
                           cfg.cpol
                         }
                         ));
      bus_plan.push_back(wr(A_SCK, word_t'(cfg.sck_div)));
      bus_plan.push_back(wr(A_CS_TIME, {8'b0, cfg.gap, cfg.hold, cfg.setup}));
      value = {3'b0, cfg.comp, cfg.start_tmo, 2'b0, cfg.tx_len, 1'b0, cfg.rx_len};
      bus_plan.push_back(wr(A_FRAME, value));
      bus_plan.push_back(wr(A_TX_CMD, cfg.tx_cmd));
      bus_plan.push_back(wr(
                         A_CRC_CFG,
                         {
                           2'b0,
                           cfg.crc_skip,
                           2'b0,
                           cfg.crc_pos,
                           6'b0,
                           cfg.field_lsb,
                           cfg.refout,
                           3'b0,
                           cfg.width
                         }
                         ));
      bus_plan.push_back(wr(A_CRC_POLY, word_t'(cfg.poly)));
      bus_plan.push_back(wr(A_CRC_INIT, word_t'(cfg.init)));
      bus_plan.push_back(wr(A_CRC_XOROUT, word_t'(cfg.xorout)));
      bus_plan.push_back(wr(A_TXCRC_CFG, {22'b0, cfg.txfield_lsb, cfg.txrefout, 3'b0, cfg.txwidth}
                         ));
      bus_plan.push_back(wr(A_TXCRC_POLY, word_t'(cfg.txpoly)));
      bus_plan.push_back(wr(A_TXCRC_INIT, word_t'(cfg.txinit)));
      bus_plan.push_back(wr(A_TXCRC_XOROUT, word_t'(cfg.txxorout)));
      bus_plan.push_back(wr(A_ERR_MASK_LO, cfg.err_mask[31:0]));
      bus_plan.push_back(wr(A_ERR_MASK_HI, cfg.err_mask[63:32]));
      bus_plan.push_back(wr(A_WARN_MASK_LO, cfg.warn_mask[31:0]));
      bus_plan.push_back(wr(A_WARN_MASK_HI, cfg.warn_mask[63:32]));
      bus_plan.push_back(wr(A_ERR_THR, word_t'(cfg.err_thr)));
      bus_plan.push_back(wr(A_PERIOD, word_t'(cfg.period)));
      bus_plan.push_back(wr(A_IRQ_EN, $urandom() & 32'h1FF));
      drain_bus();
      // The bench's copies of clamped fields follow what the block stores.
      cfg.err_thr = model.err_thr;
      if (model.crc_width != cfg.width || model.rx_len != cfg.rx_len ||
          model.comp != cfg.comp || model.crc_pos != cfg.crc_pos) begin
        report.error($sformatf("%s: configuration not taken: %s", test_name, cfg.describe()));
      end
      sensor.plans.delete();
      keep_plans();
    endtask

    task automatic start_triggers();
      bus_plan.push_back(wr(A_CTRL, {29'b0, cfg.trig_src, 1'b1}));
      drain_bus();
    endtask

    // Waits for the result of the n frames started from now on.
    task automatic wait_frames(int unsigned frames, int unsigned limit);
      longint unsigned target;
      longint unsigned start;
      target = frames_judged + longint'(frames);
      start  = cyc;
      while (frames_judged < target && cyc - start < longint'(limit)) tick();
    endtask

    // ------------------------------------------------------------------
    // The random test: episodes of one configuration each
    // ------------------------------------------------------------------
    task automatic episode(int unsigned frames);
      longint unsigned budget;
      longint unsigned target;
      longint unsigned start;
      longint unsigned reset_at;
      episodes++;
      traffic_on = 1'b0;
      stop_triggers();
      if (cfg.randomize() != 1) report.error("configuration randomize failed");
      if (test_name == "random" && episodes % 4 == 1 && cfg.frame_clocks() > 3000) begin
        // Keep most episodes short: the sweep needs many configurations.
        cfg.sck_div = 8'($urandom_range(0, 3));
        cfg.derive();
      end
      // Two episodes of every random run aim at rare cover points: ticks
      // landing in the last GAP cycle, the longest command word with CRC.
      if (test_name == "random" && episodes == 2) begin
        cfg.trig_src  = 2'd1;
        cfg.start_en  = 1'b0;
        cfg.comp_kind = 2'd0;
        if (cfg.gap < 8'd2) cfg.gap = 8'd2;
        cfg.period_kind = 3'd6;
        cfg.derive();
      end
      if (test_name == "random" && episodes == 3) begin
        cfg.tx_len   = 6'd32;
        cfg.txcrc_en = 1'b1;
        cfg.derive();
      end
      // And the shortest and the longest frame.
      if (test_name == "random" && (episodes == 4 || episodes == 5)) begin
        cfg.rx_len = (episodes == 4) ? 7'd64 : 7'd8;
        if (int'(cfg.width) + 2 > int'(cfg.rx_len)) cfg.width = 5'd6;
        cfg.fixed_pos = 1'b0;
        cfg.derive();
      end
      write_config();
      if (cyc >= trace_from || $test$plusargs("show_episodes")) begin
        $display("EPISODE %0d cycle %0d %s", episodes, cyc, cfg.describe());
      end
      rate_start  = (cfg.trig_src == 2'd0 || cfg.trig_src == 2'd3) ? 8 : 1;
      trig_random = 1'b1;
      trig_left   = 0;
      start_triggers();
      traffic_on = 1'b1;
      budget = 3 * (longint'(frames) + 2) * (longint'(cfg.frame_clocks()) + 300) +
          longint'(cfg.period) * (longint'(frames) + 2);
      target = frames_judged + longint'(frames);
      start = cyc;
      reset_at = 0;
      // Episode 6 of a random run always ends with a reset inside a frame.
      if (test_name == "random" && episodes == 6) begin
        while (model.timing.state == ST_IDLE && cyc - start < budget) tick();
        run($urandom_range(1, 10));
        do_reset($urandom_range(1, 4));
        return;
      end
      if ($urandom_range(0, 9) == 0 && episodes > 5)
        reset_at = cyc + longint'($urandom_range(1, cfg.frame_clocks() * 2));
      while (frames_judged < target && cyc - start < budget) begin
        tick();
        if (reset_at != 0 && cyc == reset_at) begin
          do_reset($urandom_range(1, 4));
          reset_at = 0;
          return;
        end
      end
      traffic_on = 1'b0;
      drain_bus();
      report.check(frames_judged >= target, $sformatf(
                   "%s: episode %0d judged %0d of %0d frames in %0d cycles (%s)",
                   test_name,
                   episodes,
                   frames_judged - (target - longint'(frames)),
                   frames,
                   budget,
                   cfg.describe()
                   ));
    endtask

    // ------------------------------------------------------------------
    // Figures and the end of a run
    // ------------------------------------------------------------------
    function longint unsigned corrupted_total();
      longint unsigned total;
      total = 0;
      for (int idx = FAULT_FLIP; idx <= FAULT_SENS_ERR; idx++) total += fault_frames[idx];
      return total;
    endfunction

    function longint unsigned corrupted_flagged();
      longint unsigned total;
      total = 0;
      for (int idx = FAULT_FLIP; idx <= FAULT_SENS_ERR; idx++) total += fault_flagged[idx];
      return total;
    endfunction

    function void print_targets();
      report.target($sformatf(
                    "snslink CRC verdict in the cycle after the last bit: %0d of %0d frames (res_valid_o in c_L + 1, c_L from the last sampling edge on SCK), required all (make test, bench %s, %s)",
                    verdict_on_time,
                    frames_judged,
                    BENCH_NAME,
                    run_id
                    ));
      report.target($sformatf(
                    "snslink frame timing exact to one clock: %0d cycles compared, sck/cs/mosi mismatches %0d; %0d frames timed (setup, half periods, hold, periods; CPOL/CPHA 00 %0d, 01 %0d, 10 %0d, 11 %0d; start-bit mode %0d), %0d gaps, mismatches %0d, required 0 (make test, bench %s, %s)",
                    cycles_compared,
                    timing_pin_mismatches,
                    frames_timed,
                    frames_timed_mode[0],
                    frames_timed_mode[1],
                    frames_timed_mode[2],
                    frames_timed_mode[3],
                    frames_timed_start,
                    gaps_checked,
                    timing_errors,
                    BENCH_NAME,
                    run_id
                    ));
      report.target($sformatf(
                    "snslink corrupted frames flagged: %0d of %0d (flips %0d/%0d, stuck MISO %0d/%0d, no answer %0d/%0d, missing start bit %0d/%0d, late start bit %0d/%0d, sensor error bits %0d/%0d); clean frames flagged %0d of %0d, required all and 0 (make test, bench %s, %s)",
                    corrupted_flagged(),
                    corrupted_total(),
                    fault_flagged[FAULT_FLIP],
                    fault_frames[FAULT_FLIP],
                    fault_flagged[FAULT_STUCK],
                    fault_frames[FAULT_STUCK],
                    fault_flagged[FAULT_SILENT],
                    fault_frames[FAULT_SILENT],
                    fault_flagged[FAULT_NO_START],
                    fault_frames[FAULT_NO_START],
                    fault_flagged[FAULT_LATE_START],
                    fault_frames[FAULT_LATE_START],
                    fault_flagged[FAULT_SENS_ERR],
                    fault_frames[FAULT_SENS_ERR],
                    clean_flagged,
                    clean_frames,
                    BENCH_NAME,
                    run_id
                    ));
    endfunction

    function void summary();
      $display(
          "SUMMARY %s: %0d cycles, %0d frames judged, %0d clean, %0d corrupted, %0d misaligned, %0d MOSI words, %0d snapshots, %0d torn-check words, %0d resets (%0d in a frame), %0d locked-write errors, %0d missed triggers (%0d in a MISS_CNT write cycle), %0d orphan verdicts after an upset (%0d in their cycle), %0d episodes",
          test_name, cyc, frames_judged, clean_frames, corrupted_total(),
          fault_frames[FAULT_MISALIGNED], mosi_frames_checked, snapshot_sets, torn_words_checked,
          resets, resets_in_frame, locked_errors_seen, model.misses, cov_miss_write,
          orphans_judged, orphans_on_time, episodes);
    endfunction

    // Every cover point of the Verification page, for the random runs.
    function bit covered_all();
      string missing;
      missing = "";
      foreach (cov_mode[idx])
      if (cov_mode[idx] == 0) missing = {missing, $sformatf(" mode%0d", idx)};
      if (cov_h2 == 0) missing = {missing, " H=2"};
      if (cov_n8 == 0) missing = {missing, " N=8"};
      if (cov_n64 == 0) missing = {missing, " N=64"};
      if (cov_comp0 == 0) missing = {missing, " COMP=0"};
      if (cov_comp31 == 0) missing = {missing, " COMP=31"};
      if (cov_nt0 == 0) missing = {missing, " NT=0"};
      if (cov_nt32_txcrc == 0) missing = {missing, " NT=32+TXCRC"};
      if (cov_start_k1 == 0) missing = {missing, " start_k=1"};
      if (cov_start_klast == 0) missing = {missing, " start_k=WS-1"};
      if (cov_timeout == 0) missing = {missing, " timeout"};
      if (cov_pos_first == 0) missing = {missing, " crc_first"};
      if (cov_pos_last == 0) missing = {missing, " crc_last"};
      foreach (cov_flag[idx])
      if (cov_flag[idx] == 0) missing = {missing, $sformatf(" flag%0d", idx)};
      if (cov_thr_reached == 0) missing = {missing, " threshold"};
      if (cov_link_cleared == 0) missing = {missing, " link_cleared"};
      foreach (cov_miss_src[idx]) begin
        if (cov_miss_src[idx] == 0) missing = {missing, $sformatf(" miss_src%0d", idx)};
      end
      if (cov_tick_last_gap == 0) missing = {missing, " tick_in_last_gap"};
      if (cov_accept_in_last_bit == 0) missing = {missing, " accept_in_last_bit"};
      if (cov_snap_in_verdict == 0) missing = {missing, " snapshot_in_verdict"};
      if (cov_locked_error == 0) missing = {missing, " locked_error"};
      if (cov_reset_in_frame == 0) missing = {missing, " reset_in_frame"};
      if (missing != "")
        report.error($sformatf("%s: cover points not reached:%s", test_name, missing));
      return missing == "";
    endfunction

    // ------------------------------------------------------------------
    // Directed corners
    // ------------------------------------------------------------------
    // A plain configuration that a directed test edits: no faults beyond
    // what the test plans, single-shot triggers.
    task automatic base_config();
      // The solver takes a dist as a hard choice, so the fields a test
      // fixes are set after randomize().
      if (cfg.randomize() != 1) report.error("base configuration randomize failed");
      cfg.start_en = 1'b0;
      cfg.crc_en = 1'b1;
      cfg.stuck_en = 1'b1;
      cfg.sck_div = 8'($urandom_range(0, 3));
      cfg.setup = 8'($urandom_range(0, 4));
      cfg.hold = 8'($urandom_range(0, 4));
      cfg.gap = 8'($urandom_range(0, 4));
      cfg.trig_src = 2'd0;
      cfg.rx_len = 7'($urandom_range(18, 40));
      cfg.err_thr = 8'(TB_CFG.err_thr_max);
      cfg.comp_kind = 2'd2;
      cfg.derive();
      cfg.err_mask  = '0;
      cfg.warn_mask = '0;
    endtask

    // Applies cfg (stopping the block first) and sends n frames of the
    // given fault by single shots, waiting for each result.
    task automatic send_frames(int unsigned frames, fault_e fault);
      for (int unsigned idx = 0; idx < frames; idx++) begin
        sensor.plans.delete();
        sensor.plans.push_back(make_plan(fault));
        while (model.busy) tick();
        bus_plan.push_back(wr(A_CMD, 32'h1));
        wait_frames(1, cfg.frame_clocks() * 2 + 200);
      end
    endtask

    task automatic apply_config();
      stop_triggers();
      write_config();
      sensor.plans.delete();
      start_triggers();
    endtask

    function void expect_count(string what, longint unsigned got, longint unsigned want);
      report.check(got == want, $sformatf("%s: %s: %0d, expected %0d", test_name, what, got, want));
    endfunction

    task automatic test_short_long();
      longint unsigned count_before;
      for (int kind = 0; kind < 4; kind++) begin
        base_config();
        cfg.rx_len = (kind < 2) ? 7'd8 : 7'd64;
        cfg.cpha   = kind[0];
        cfg.cpol   = 1'($urandom_range(0, 1));
        if (int'(cfg.width) + 2 > int'(cfg.rx_len)) cfg.width = 5'd5;
        cfg.comp_kind = 2'd2;
        cfg.derive();
        apply_config();
        count_before = frames_judged;
        send_frames(3, FAULT_NONE);
        send_frames(1, FAULT_FLIP);
        if (cfg.rx_len == 7'd64) send_frames(1, FAULT_STUCK);
        expect_count($sformatf("frames of N = %0d, CPHA %0d", cfg.rx_len, cfg.cpha),
                     frames_judged - count_before, (cfg.rx_len == 7'd64) ? 5 : 4);
      end
    endtask

    task automatic test_sck_div4();
      longint unsigned count_before;
      for (int mode = 0; mode < 4; mode++) begin
        base_config();
        cfg.sck_div = 8'd0;
        cfg.cpol = mode[1];
        cfg.cpha = mode[0];
        cfg.setup = 8'($urandom_range(0, 2));
        cfg.hold = 8'($urandom_range(0, 2));
        cfg.gap = 8'd0;
        cfg.tx_len = 6'($urandom_range(1, 16));
        cfg.txcrc_en = 1'b1;
        cfg.comp_kind = 2'd2;
        cfg.derive();
        apply_config();
        count_before = frames_judged;
        send_frames(3, FAULT_NONE);
        // Back to back at the shortest gap: periodic ticks faster than frames.
        bus_plan.push_back(wr(A_PERIOD, 32'd0));
        bus_plan.push_back(wr(A_CTRL, 32'h3));
        wait_frames(3, 20000);
        stop_triggers();
        // A tick accepted while the triggers stop still runs its frame.
        report.check(
            frames_judged - count_before >= 6, $sformatf(
            "%s: %0d frames at H = 2, mode %0d", test_name, frames_judged - count_before, mode));
      end
    endtask

    // The shifted word a sampler one clock off the window takes: with the
    // delay one past the window every sample takes the bit count_before it.
    function bit shifted_detected(frame_plan plan, bit late);
      logic [63:0] word;
      bit message[$];
      crc_word_t field;
      int unsigned n;
      n = int'(cfg.rx_len);
      word = '0;
      for (int unsigned idx = 0; idx < n; idx++) begin
        int unsigned pos;
        bit value;
        pos = n - 1 - idx;
        if (late)
          value = (idx == 0) ? (cfg.cpha ? sensor.idle_level : sensor.idle_level) :
            plan.data[pos+1];
        else value = (idx + 1 < n) ? plan.data[pos-1] : sensor.idle_level;
        word[pos] = value;
      end
      message_of(word, message);
      field = '0;
      for (int idx = 0; idx < int'(cfg.width); idx++) field[idx] = word[int'(cfg.crc_pos)+idx];
      if (cfg.field_lsb) field = reflect(field, int'(cfg.width));
      return crc_by_division(cfg.rx_params(), message) != field;
    endfunction

    task automatic test_comp_limits();
      int lowest, highest;
      for (int kind = 0; kind < 4; kind++) begin
        base_config();
        cfg.stuck_en = 1'b0;
        cfg.cpha = kind[0];
        cfg.fixed_comp = 1'b1;
        cfg.comp = kind[1] ? 5'd31 : 5'd0;
        cfg.hold = 8'd40;
        cfg.setup = 8'd40;
        cfg.derive();
        cfg.delay_window(int'(cfg.comp), lowest, highest);
        for (int edge_kind = 0; edge_kind < 4; edge_kind++) begin
          frame_plan plan;
          bit outside;
          outside = edge_kind >= 2;
          if (outside && edge_kind == 2 && lowest == 0) continue;
          cfg.sensor_delay = (edge_kind == 0) ? lowest : (edge_kind == 1) ? highest :
              (edge_kind == 2) ? lowest - 1 : highest + 1;
          apply_config();
          for (int attempt = 0; attempt < 100; attempt++) begin
            plan = make_plan(FAULT_NONE);
            if (!outside || shifted_detected(plan, edge_kind == 3)) break;
          end
          if (outside) begin
            // One clock outside the window: the bench claims a CRC error.
            plan.fault = FAULT_FLIP;
            plan.want_crc_err = 1'b1;
            plan.want_ok = 1'b0;
            plan.mosi_expected.delete();
          end
          sensor.plans.delete();
          sensor.plans.push_back(plan);
          while (model.busy) tick();
          bus_plan.push_back(wr(A_CMD, 32'h1));
          wait_frames(1, cfg.frame_clocks() * 2 + 200);
        end
      end
      report.check(fault_frames[FAULT_FLIP] >= 6 && clean_frames >= 8, $sformatf(
                   "%s: %0d frames in the window, %0d outside",
                   test_name,
                   clean_frames,
                   fault_frames[FAULT_FLIP]
                   ));
    endtask

    task automatic test_trig_busy();
      word_t value;
      longint unsigned misses_before;
      longint unsigned accepts_before;
      int unsigned issued;
      base_config();
      cfg.rx_len  = 7'd32;
      cfg.sck_div = 8'd4;
      cfg.derive();
      apply_config();
      // Single shot while busy.
      bus_plan.push_back(wr(A_MISS_CNT, 32'd0));
      bus_plan.push_back(wr(A_STATUS, 32'h1FF));
      drain_bus();
      misses_before = model.misses;
      accepts_before = model.accepts;
      issued = 0;
      sensor.plans.push_back(make_plan(FAULT_NONE));
      bus_plan.push_back(wr(A_CMD, 32'h1));
      drain_bus();
      run(3);
      repeat (3) begin
        report.check(model.busy, $sformatf(
                     "%s: block not busy for the missed single shot", test_name));
        bus_plan.push_back(wr(A_CMD, 32'h1));
        drain_bus();
        issued++;
        run(5);
      end
      wait_frames(1, 20000);
      wait_idle();
      read_reg(A_MISS_CNT, value);
      report.check_equal({test_name, ": MISS_CNT after single shots while busy"}, 64'(value),
                         64'(issued));
      read_reg(A_STATUS, value);
      report.check(value[S_TRIG_MISS] === 1'b1, {test_name, ": TRIG_MISS after single shots"});
      expect_count("frames started by four single shots", model.accepts - accepts_before, 1);
      // Periodic ticks faster than frames: every tick while busy is missed.
      bus_plan.push_back(wr(A_STATUS, 32'h1FF));
      bus_plan.push_back(wr(A_MISS_CNT, 32'd0));
      bus_plan.push_back(wr(A_PERIOD, word_t'(cfg.frame_clocks() / 3)));
      bus_plan.push_back(wr(A_CTRL, 32'h3));
      drain_bus();
      misses_before = model.misses;
      wait_frames(4, 40000);
      stop_triggers();
      read_reg(A_MISS_CNT, value);
      report.check_equal({test_name, ": MISS_CNT after periodic ticks"}, 64'(value),
                         64'(model.misses - misses_before));
      report.check(model.misses - misses_before >= 4, {test_name, ": periodic ticks missed"});
      // External edges while busy.
      bus_plan.push_back(wr(A_STATUS, 32'h1FF));
      bus_plan.push_back(wr(A_MISS_CNT, 32'd0));
      bus_plan.push_back(wr(A_CTRL, 32'h5));
      drain_bus();
      misses_before  = model.misses;
      accepts_before = model.accepts;
      pulse_trigger(3);
      run(8);
      repeat (2) begin
        report.check(model.busy, {test_name, ": block not busy for the external edge"});
        pulse_trigger(2);
        run(4);
      end
      wait_frames(1, 20000);
      stop_triggers();
      read_reg(A_MISS_CNT, value);
      report.check_equal({test_name, ": MISS_CNT after external edges"}, 64'(value), 64'(2));
      read_reg(A_STATUS, value);
      report.check(value[S_TRIG_MISS] === 1'b1, {test_name, ": TRIG_MISS after external edges"});
      expect_count("frames started by three external edges", model.accepts - accepts_before, 1);
    endtask

    task automatic test_err_thr();
      word_t value;
      int unsigned thresholds[3];
      thresholds = '{1, 3, TB_CFG.err_thr_max};
      foreach (thresholds[tdx]) begin
        base_config();
        cfg.err_thr = 8'(thresholds[tdx]);
        cfg.derive();
        apply_config();
        bus_plan.push_back(wr(A_STATUS, 32'h1FF));
        drain_bus();
        // One short of the threshold, a good frame restarts the count.
        send_frames(thresholds[tdx] - 1, FAULT_FLIP);
        report.check(!model.check.link && mid.link_fault === 1'b0, $sformatf(
                     "%s: link fault count_before the threshold %0d", test_name, thresholds[tdx]));
        send_frames(1, FAULT_NONE);
        read_reg(A_STATE, value);
        report.check_equal($sformatf("%s: ERR_CNT after a good frame", test_name), 64'(value[15:8]),
                           64'd0);
        // The bad frame that reaches the threshold raises it.
        send_frames(thresholds[tdx], FAULT_FLIP);
        run(2);
        report.check(model.check.link && mid.link_fault === 1'b1, $sformatf(
                     "%s: no link fault at the threshold %0d", test_name, thresholds[tdx]));
        read_reg(A_STATE, value);
        report.check_equal($sformatf("%s: ERR_CNT at the threshold", test_name), 64'(value[15:8]),
                           64'(thresholds[tdx]));
        // A good frame keeps the fault; a clear in a verdict cycle of a
        // bad frame: the set wins when that frame reaches the threshold.
        send_frames(1, FAULT_NONE);
        report.check(mid.link_fault === 1'b1, {test_name, ": a good frame cleared the link fault"});
        verdict_req = wr(A_STATUS, 32'h80);
        send_frames(1, FAULT_FLIP);
        run(2);
        report.check(verdict_req.valid == 1'b0, {test_name, ": the clear missed the verdict cycle"
                     });
        report.check((mid.link_fault === 1'b1) == (thresholds[tdx] == 1), $sformatf(
                     "%s: clear in the verdict cycle, threshold %0d: link %b",
                     test_name,
                     thresholds[tdx],
                     mid.link_fault
                     ));
        bus_plan.push_back(wr(A_STATUS, 32'h80));
        drain_bus();
        run(2);
        report.check(mid.link_fault === 1'b0, {test_name, ": the link fault did not clear"});
        read_reg(A_STATE, value);
        report.check_equal({test_name, ": ERR_CNT after the clear"}, 64'(value[15:8]), 64'd0);
      end
    endtask

    task automatic test_crc_pos();
      for (int kind = 0; kind < 4; kind++) begin
        base_config();
        cfg.fixed_pos = 1'b1;
        cfg.crc_pos   = kind[0] ? 6'd0 : 6'(int'(cfg.rx_len) - int'(cfg.width));
        cfg.crc_skip  = 6'(kind[1]);
        cfg.field_lsb = 1'($urandom_range(0, 1));
        cfg.derive();
        apply_config();
        send_frames(3, FAULT_NONE);
        send_frames(3, FAULT_FLIP);
      end
      expect_count("clean frames with the field first and last", clean_frames, 12);
      expect_count("flipped frames with the field first and last", fault_flagged[FAULT_FLIP], 12);
    endtask

    task automatic test_start_window();
      longint unsigned count_before;
      for (int kind = 0; kind < 3; kind++) begin
        base_config();
        cfg.start_en = 1'b1;
        cfg.start_pol = 1'($urandom_range(0, 1));
        cfg.start_tmo = 8'($urandom_range(3, 12));
        cfg.cpha = 1'($urandom_range(0, 1));
        cfg.derive();
        apply_config();
        count_before = longint'(cov_start_k1) + longint'(cov_start_klast) + longint'(cov_timeout);
        for (int idx = 0; idx < 3; idx++) begin
          frame_plan   plan;
          int unsigned window;
          window = int'(cfg.start_tmo) + 1;
          plan   = make_plan(kind == 2 ? FAULT_NO_START : FAULT_NONE);
          if (kind < 2) begin
            // Rebuild the stream with the start bit at k = 1 or WS - 1.
            int unsigned start_k;
            start_k = (kind == 0) ? 1 : window - 1;
            plan.stream.delete();
            for (int unsigned sdx = 0; sdx < start_k; sdx++) plan.stream.push_back(!cfg.start_pol);
            plan.stream.push_back(cfg.start_pol);
            for (int bdx = int'(cfg.rx_len) - 1; bdx >= 0; bdx--)
            plan.stream.push_back(plan.data[bdx]);
            plan.want_periods = start_k + 1 + int'(cfg.rx_len);
          end
          sensor.plans.delete();
          sensor.plans.push_back(plan);
          while (model.busy) tick();
          bus_plan.push_back(wr(A_CMD, 32'h1));
          wait_frames(1, cfg.frame_clocks() * 2 + 200);
        end
        expect_count($sformatf("start-bit corner %0d reached", kind),
                     longint'(cov_start_k1) + longint'(cov_start_klast) + longint'(cov_timeout) - count_before,
                     3);
      end
    endtask

    task automatic test_torn();
      base_config();
      cfg.trig_src = 2'd1;
      cfg.derive();
      cfg.period = 24'(cfg.frame_clocks());
      apply_config();
      for (int idx = 0; idx < 12; idx++) begin
        longint unsigned words_before;
        words_before = torn_words_checked;
        // RES_STAT in the verdict cycle: the snapshot takes the frame count_before.
        verdict_req  = rd(A_RES_STAT);
        while (verdict_req.valid) tick();
        tick();
        bus_plan.push_back(rd(A_RES_DATA_LO));
        repeat ($urandom_range(0, 3)) bus_plan.push_back('0);
        bus_plan.push_back(rd(A_RES_DATA_HI));
        bus_plan.push_back(rd(A_RES_CRC));
        drain_bus();
        tick();
        expect_count("words checked after a RES_STAT read in a verdict cycle",
                     torn_words_checked - words_before, 3);
      end
      report.check(cov_snap_in_verdict >= 12, {test_name, ": snapshot reads in verdict cycles"});
      stop_triggers();
    endtask

    task automatic test_clamps();
      word_t value;
      stop_triggers();
      bus_plan.push_back(wr(A_FRAME, 32'h0000_3F00));
      drain_bus();
      read_reg(A_FRAME, value);
      report.check_equal({test_name, ": RX_LEN 0 and TX_LEN 63 stored as"}, 64'(value),
                         64'h0000_2008);
      bus_plan.push_back(wr(A_FRAME, 32'h0000_007F));
      drain_bus();
      read_reg(A_FRAME, value);
      report.check_equal({test_name, ": RX_LEN 127 stored as"}, 64'(value), 64'h0000_0040);
      bus_plan.push_back(wr(A_CRC_CFG, 32'h0000_0000));
      drain_bus();
      read_reg(A_CRC_CFG, value);
      report.check_equal({test_name, ": WIDTH 0 stored as"}, 64'(value), 64'd3);
      bus_plan.push_back(wr(A_CRC_CFG, 32'h0000_001F));
      drain_bus();
      read_reg(A_CRC_CFG, value);
      report.check_equal({test_name, ": WIDTH 31 stored as"}, 64'(value), 64'd16);
      bus_plan.push_back(wr(A_TXCRC_CFG, 32'h0000_0000));
      drain_bus();
      read_reg(A_TXCRC_CFG, value);
      report.check_equal({test_name, ": TX WIDTH 0 stored as"}, 64'(value), 64'd3);
      bus_plan.push_back(wr(A_ERR_THR, 32'd0));
      drain_bus();
      read_reg(A_ERR_THR, value);
      report.check_equal({test_name, ": ERR_THR 0 stored as"}, 64'(value), 64'd1);
      bus_plan.push_back(wr(A_ERR_THR, 32'd255));
      drain_bus();
      read_reg(A_ERR_THR, value);
      report.check_equal({test_name, ": ERR_THR 255 stored as"}, 64'(value),
                         64'(TB_CFG.err_thr_max));
      bus_plan.push_back(wr(A_SCK, 32'd0));
      drain_bus();
      read_reg(A_SCK, value);
      report.check_equal({test_name, ": SCK_DIV 0 stored as"}, 64'(value), 64'(TB_CFG.sck_div_min));
      // Strobes merge count_before the clamp: RX_LEN byte alone.
      bus_plan.push_back(wr(A_FRAME, 32'hFFFF_FF05, 4'b0001));
      drain_bus();
      read_reg(A_FRAME, value);
      report.check_equal({test_name, ": FRAME byte 0 of 5 stored as"}, 64'(value), 64'h0000_0008);
    endtask

    task automatic test_bad_access();
      logic [11:0] read_only[6];
      logic [11:0] locked[17];
      read_only = '{A_ID, A_STATE, A_RES_STAT, A_RES_DATA_LO, A_RES_DATA_HI, A_RES_CRC};
      locked = '{
          A_FORMAT,
          A_SCK,
          A_CS_TIME,
          A_FRAME,
          A_CRC_CFG,
          A_CRC_POLY,
          A_CRC_INIT,
          A_CRC_XOROUT,
          A_TXCRC_CFG,
          A_TXCRC_POLY,
          A_TXCRC_INIT,
          A_TXCRC_XOROUT,
          A_ERR_MASK_LO,
          A_ERR_MASK_HI,
          A_WARN_MASK_LO,
          A_WARN_MASK_HI,
          A_ERR_THR
      };
      stop_triggers();
      for (int unsigned word = 0; word < 1024; word++) begin
        logic [11:0] addr;
        addr = 12'(word * 4);
        if (block_model::is_mapped(addr)) continue;
        expect_error(rd(addr | 12'($urandom_range(0, 3))), "read of unmapped");
        expect_error(wr(addr, $urandom(), 4'($urandom_range(0, 15))), "write to unmapped");
      end
      foreach (read_only[idx]) begin
        expect_error(wr(read_only[idx], $urandom(), 4'hF), "write to read-only");
        expect_error(wr(read_only[idx], $urandom(), 4'h0), "strobeless write to read-only");
      end
      // Locked registers while a frame owns them (long frames, slow SCK).
      base_config();
      cfg.sck_div = 8'd40;
      cfg.rx_len  = 7'd64;
      cfg.derive();
      apply_config();
      foreach (locked[idx]) begin
        sensor.plans.push_back(make_plan(FAULT_NONE));
        bus_plan.push_back(wr(A_CMD, 32'h1));
        drain_bus();
        run(4);
        report.check(model.busy, {test_name, ": block not busy for the locked writes"});
        expect_error(wr(locked[idx], $urandom(), 4'hF), "locked write");
        expect_error(wr(locked[idx], $urandom(), 4'h0), "strobeless locked write");
        wait_frames(1, 40000);
        wait_idle();
      end
      // The write in the accept cycle is locked too.
      sensor.plans.push_back(make_plan(FAULT_NONE));
      bus_plan.push_back(wr(A_CMD, 32'h1));
      bus_plan.push_back(wr(A_FORMAT, model.read_value(A_FORMAT)));
      drain_bus();
      tick();
      report.check(last_rsp.error === 1'b1, {test_name, ": write in the accept cycle accepted"});
      wait_frames(1, 40000);
    endtask

    // MISS_CNT written in the cycle of a missed trigger (Registers, MISS_CNT
    // and Bus errors): a write with a strobe loads the merged value and the
    // miss of that cycle is not counted; a write with no strobe changes
    // nothing and the miss counts. A single shot written in cycle c is
    // the event of c + 1, so CMD.START followed by the MISS_CNT write puts
    // both in one cycle.
    task automatic miss_in_write_cycle(word_t wdata, logic [3:0] wstrb, word_t want, string what);
      word_t value;
      longint unsigned misses_before;
      int unsigned hits_before;
      report.check(model.busy, $sformatf("%s: %s: block not busy", test_name, what));
      misses_before = model.misses;
      hits_before   = cov_miss_write;
      bus_plan.push_back(wr(A_CMD, 32'h1));
      bus_plan.push_back(wr(A_MISS_CNT, wdata, wstrb));
      drain_bus();
      tick();
      report.check(last_rsp.valid === 1'b1 && last_rsp.error === 1'b0, $sformatf(
                   "%s: %s: the MISS_CNT write answered %b/%b",
                   test_name,
                   what,
                   last_rsp.valid,
                   last_rsp.error
                   ));
      report.check(cov_miss_write == hits_before + 1 && model.misses == misses_before + 1,
                   $sformatf("%s: %s: the miss did not fall in the write cycle", test_name, what));
      read_reg(A_MISS_CNT, value);
      report.check_equal($sformatf("%s: %s: MISS_CNT", test_name, what), 64'(value), 64'(want));
      read_reg(A_STATUS, value);
      report.check(value[S_TRIG_MISS] === 1'b1, $sformatf("%s: %s: TRIG_MISS", test_name, what));
    endtask

    task automatic test_miss_cnt_write();
      word_t value;
      base_config();
      cfg.rx_len  = 7'd64;
      cfg.sck_div = 8'd30;
      cfg.derive();
      apply_config();
      bus_plan.push_back(wr(A_MISS_CNT, 32'd0));
      bus_plan.push_back(wr(A_STATUS, 32'h1FF));
      drain_bus();
      // A write with no strobe and no miss changes nothing.
      bus_plan.push_back(wr(A_MISS_CNT, 32'h0000_BEEF, 4'b0000));
      drain_bus();
      read_reg(A_MISS_CNT, value);
      report.check_equal({test_name, ": MISS_CNT after a strobeless write"}, 64'(value), 64'd0);
      // One long frame; every case below lands inside it.
      sensor.plans.push_back(make_plan(FAULT_NONE));
      bus_plan.push_back(wr(A_CMD, 32'h1));
      drain_bus();
      run(4);
      miss_in_write_cycle(32'h0000_1234, 4'b0000, 32'd1, "no strobe, miss counts");
      miss_in_write_cycle(32'h0000_0040, 4'b1111, 32'h40, "all strobes, value loaded");
      miss_in_write_cycle(32'hAB07_AB07, 4'b0001, 32'h07, "byte 0, merged value loaded");
      // A strobe on the reserved bytes alone is still a write with a strobe:
      // the merged value (unchanged) is loaded and the miss not counted.
      miss_in_write_cycle(32'hFFFF_FFFF, 4'b1100, 32'h07, "reserved bytes only, value kept");
      miss_in_write_cycle(32'h0000_FFFF, 4'b0011, 32'hFFFF, "saturated value loaded");
      miss_in_write_cycle(32'h0000_0000, 4'b0000, 32'hFFFF, "no strobe at saturation");
      wait_frames(1, 40000);
      wait_idle();
      expect_count("frames of the MISS_CNT test", frames_judged, 1);
    endtask

    // RES_CRC[31:16] is the snapshot's COUNT (Registers, Map and Reading a
    // multi-word result): equal to the COUNT of the RES_STAT read that took
    // the snapshot; a second RES_STAT read between a reader's RES_STAT and
    // its RES_CRC moves the snapshot, and RES_CRC's COUNT shows it.
    task automatic test_res_crc_count();
      word_t stat_a;
      word_t stat_b;
      word_t value;
      longint unsigned judged;
      base_config();
      apply_config();
      // Before any frame the snapshot is 0.
      read_reg(A_RES_STAT, stat_a);
      read_reg(A_RES_CRC, value);
      report.check_equal({test_name, ": RES_STAT before any frame"}, 64'(stat_a), 64'd0);
      report.check_equal({test_name, ": RES_CRC before any frame"}, 64'(value), 64'd0);
      for (int round = 0; round < 6; round++) begin
        send_frames(1, (round % 3 == 2) ? FAULT_FLIP : FAULT_NONE);
        // One reader: RES_STAT, then RES_CRC.
        read_reg(A_RES_STAT, stat_a);
        read_reg(A_RES_CRC, value);
        report.check_equal($sformatf("%s: round %0d: RES_CRC COUNT", test_name, round),
                           64'(value[31:16]), 64'(stat_a[15:0]));
        report.check_equal($sformatf("%s: round %0d: RES_CRC CRC", test_name, round),
                           64'(value[15:0]), 64'(history[stat_a[15:0]].crc));
        report.check(stat_a[15:0] == 16'(frames_judged), $sformatf(
                     "%s: round %0d: RES_STAT COUNT %0d after %0d frames",
                     test_name,
                     round,
                     stat_a[15:0],
                     frames_judged
                     ));
        // A second reader's RES_STAT after a further frame, between the
        // first reader's RES_STAT and its RES_CRC.
        read_reg(A_RES_STAT, stat_a);
        judged = frames_judged;
        send_frames(1, FAULT_NONE);
        report.check(frames_judged == judged + 1, {test_name, ": no frame between the reads"});
        read_reg(A_RES_STAT, stat_b);
        read_reg(A_RES_DATA_LO, value);
        read_reg(A_RES_CRC, value);
        report.check(stat_b[15:0] == stat_a[15:0] + 16'd1, $sformatf(
                     "%s: round %0d: second RES_STAT COUNT %0d, first %0d",
                     test_name,
                     round,
                     stat_b[15:0],
                     stat_a[15:0]
                     ));
        report.check_equal($sformatf(
                           "%s: round %0d: RES_CRC COUNT after a second reader", test_name, round),
                           64'(value[31:16]), 64'(stat_b[15:0]));
        report.check(value[31:16] != stat_a[15:0], $sformatf(
                     "%s: round %0d: RES_CRC does not show the moved snapshot", test_name, round));
      end
      // After a reset the snapshot and its COUNT are 0 again.
      do_reset(2);
      read_reg(A_RES_CRC, value);
      report.check_equal({test_name, ": RES_CRC after a reset"}, 64'(value), 64'd0);
    endtask

    // The orphan-frame rule (Architecture, The last bit), reached by one
    // upset of the sampler's period count P (its periods_o register): in
    // mid-frame P is lowered below the number of samples already taken, so
    // the frame's last sample (sample P - 1) can no longer come. The timing
    // generator ends the frame at its next period decision (Architecture,
    // SCK and CS); the frame then ends with a timeout verdict, DATA 0, which
    // the error counter and the link fault see, and the block takes
    // triggers again. The model takes the same upset; the pins and the bus
    // are compared with it in every cycle. Round 0: the ready cycle decides
    // (D = 0, a long gap); round 1: the sample strobes still in the delay
    // line decide (D = 31, the shortest gap); both in start-bit mode before
    // a start bit (no data bit taken). Round 2: no start-bit mode, so the
    // frame took data bits into its CRC before it ended.
    task automatic test_orphan_upset();
      word_t value;
      for (int round = 0; round < 3; round++) begin
        frame_plan plan;
        longint unsigned guard;
        longint unsigned judged;
        longint unsigned orphans;
        snslink_pkg::per_t lowered;
        base_config();
        cfg.start_en = round < 2;
        cfg.start_pol = 1'($urandom_range(0, 1));
        cfg.idle_level = !cfg.start_pol;
        cfg.start_tmo = 8'd20;
        cfg.rx_len = (round < 2) ? 7'd16 : 7'd40;
        cfg.sck_div = (round < 2) ? 8'd0 : 8'd1;
        cfg.cpha = (round < 2) ? 1'(round) : 1'($urandom_range(0, 1));
        cfg.err_thr = 8'd1;
        cfg.fixed_comp = round < 2;
        cfg.comp = (round == 0) ? 5'd0 : 5'd31;
        cfg.gap = (round == 0) ? 8'd12 : 8'd0;
        cfg.hold = (round == 0) ? 8'd2 : 8'd0;
        cfg.derive();
        apply_config();
        bus_plan.push_back(wr(A_STATUS, 32'h1FF));
        drain_bus();
        // Acknowledge only: no sample of the frame is a start bit (round 2:
        // a clean frame, of which the sensor sends the first bits only).
        plan = make_plan((round < 2) ? FAULT_NO_START : FAULT_NONE);
        plan.orphan = 1'b1;
        plan.want_periods = 0;
        sensor.plans.delete();
        sensor.plans.push_back(plan);
        bus_plan.push_back(wr(A_CMD, 32'h1));
        drain_bus();
        guard = 0;
        while (!(model.sampler.active && model.sampler.sample_idx >= 5) && guard < 5000) begin
          tick();
          guard++;
        end
        report.check(
            model.sampler.active && model.sampler.sample_idx >= 5 &&
                     model.timing.state inside {ST_LEAD, ST_TRAIL},
            $sformatf("%s: round %0d: frame not in its periods for the upset", test_name, round));
        // P lowered to 3: samples 0 .. 4 are already taken.
        lowered = snslink_pkg::per_t'(3);
        model.sampler.periods = int'(lowered);
        upset_armed = 1'b1;
        vif.upset_periods = lowered;
        vif.upset_seq++;
        tick();
        report.check_equal($sformatf(
                           "%s: round %0d: period count after the deposit", test_name, round),
                           64'(vif.upset_readback), 64'(lowered));
        judged  = frames_judged;
        orphans = orphans_judged;
        guard   = 0;
        while (orphans_judged == orphans && guard < 5000) begin
          tick();
          guard++;
        end
        report.check(orphans_judged == orphans + 1 && frames_judged == judged, $sformatf(
                     "%s: round %0d: no orphan verdict (%0d orphan, %0d other results)",
                     test_name,
                     round,
                     orphans_judged - orphans,
                     frames_judged - judged
                     ));
        run(3);
        vif.assert_on_seq++;
        report.check(!model.busy, $sformatf("%s: round %0d: still busy", test_name, round));
        report.check(mid.link_fault === 1'b1, $sformatf(
                     "%s: round %0d: the orphan verdict did not raise the link fault (ERR_THR 1)",
                     test_name,
                     round
                     ));
        read_reg(A_STATE, value);
        report.check_equal($sformatf(
                           "%s: round %0d: STATE after the orphan verdict", test_name, round),
                           64'(value & 32'h0000_FF03), 64'h0000_0102);
        read_reg(A_STATUS, value);
        report.check_equal($sformatf(
                           "%s: round %0d: STATUS after the orphan verdict", test_name, round),
                           64'(value & 32'h0000_01FF), 64'h0000_0089);
        // The block polls again: clean frames with a start bit.
        bus_plan.push_back(wr(A_STATUS, 32'h1FF));
        drain_bus();
        judged = frames_judged;
        send_frames(2, FAULT_NONE);
        expect_count($sformatf("round %0d: clean frames after the orphan", round),
                     frames_judged - judged, 2);
        expect_count($sformatf("round %0d: clean frames flagged", round), clean_flagged, 0);
      end
      expect_count("orphan verdicts in their cycle", orphans_on_time, 3);
    endtask

    // The pins while a reset is applied (Interfaces, Reset): cs_no 1, every
    // other output and the response 0.
    function void expect_pins_in_reset(string when);
      report.check(
          vif.cs_n === 1'b1 && vif.sck === 1'b0 && vif.mosi === 1'b0 &&
                       vif.irq === 1'b0 && vif.link_fault === 1'b0 && vif.res_valid === 1'b0 &&
                       vif.res === '0 && bvif.rsp.valid === 1'b0,
          $sformatf(
          "%s: %s: cs_n %b sck %b mosi %b irq %b link %b res_valid %b res %h rsp.valid %b; cs_n 1, all else 0 due",
          test_name,
          when,
          vif.cs_n,
          vif.sck,
          vif.mosi,
          vif.irq,
          vif.link_fault,
          vif.res_valid,
          vif.res,
          bvif.rsp.valid
          ));
    endfunction

    // rst_ni low for GLITCH_WIDTH from GLITCH_FALL after the edge just
    // passed, so no edge sees it low; the pins are checked just before the
    // fall, during the pulse and after it. The pins of this cycle were
    // captured in its middle, before the pulse: the tick of the coming edge
    // compares them with the model as it was, then the model takes the
    // reset that came inside the cycle and that edge again, from reset (it
    // sees rst_ni high), as the tick does for a reset seen in the middle of
    // a cycle.
    task automatic reset_glitch_pulse();
      block_in_t in;
      fork
        begin
          #(GLITCH_FALL);
          report.check(vif.irq === 1'b1 && vif.res !== '0, $sformatf(
                       "%s: irq_o %b, res_o %h just before the reset pulse: 1 and a result due",
                       test_name,
                       vif.irq,
                       vif.res
                       ));
          vif.rst_n = 1'b0;
          #1;
          expect_pins_in_reset("1 time unit into the reset pulse");
          #(GLITCH_WIDTH - 1);
          vif.rst_n = 1'b1;
          #1;
          expect_pins_in_reset("after the reset pulse, before the next edge");
        end
      join_none
      resets++;
      rst_quiet_left = 4;
      tick();
      model.reset();
      sensor.abort_all();
      history.delete();
      snap_known = 1'b1;
      snap_expect = '0;
      last_cs_rise_known = 1'b0;
      in = '{default: 0};
      in.rst_n = 1'b1;
      in.miso = mid.miso;
      in.trig = mid.trig;
      model.eval(in);
      model.step(in);
    endtask

    // A reset pulse shorter than a cycle between two edges, after frames
    // with a result on res_o and the interrupt on, and 20 cycles with no bus
    // request: every output at its reset value at once, requests dropped up
    // to the second edge after the pulse and answered from the third, the
    // registers and the result at their reset values, then frames again.
    task automatic test_reset_glitch();
      word_t value;
      longint unsigned judged;
      base_config();
      apply_config();
      bus_plan.push_back(wr(A_IRQ_EN, 32'h1FF));
      drain_bus();
      send_frames(2, FAULT_NONE);
      traffic_on = 1'b0;
      wait_idle();
      run(20);
      reset_glitch_pulse();
      // No request at the first edge after the pulse; a read of ID at the
      // second (the block is still in reset there) and at the third (the
      // first edge to sample the bus).
      bus_plan.push_back(rd(A_ID));
      bus_plan.push_back(rd(A_ID));
      tick();
      expect_pins_at_edge(1);
      report.check(last_rsp.valid === 1'b0, $sformatf(
                   "%s: a response at the second edge after the pulse", test_name));
      tick();
      expect_pins_at_edge(2);
      report.check(last_rsp.valid === 1'b0, $sformatf(
                   "%s: the read at the second edge after the pulse was answered", test_name));
      tick();
      report.check(
          last_rsp.valid === 1'b1 && last_rsp.error === 1'b0 && last_rsp.rdata === 32'h534C_0001,
          $sformatf(
          "%s: the read of ID at the third edge after the pulse answered valid %b error %b rdata 0x%08h, ID due",
          test_name,
          last_rsp.valid,
          last_rsp.error,
          last_rsp.rdata
          ));
      run(4);
      read_reg(A_CTRL, value);
      report.check_equal({test_name, ": CTRL after the pulse"}, 64'(value), 64'h0);
      read_reg(A_STATUS, value);
      report.check_equal({test_name, ": STATUS after the pulse"}, 64'(value), 64'h0);
      read_reg(A_IRQ_EN, value);
      report.check_equal({test_name, ": IRQ_EN after the pulse"}, 64'(value), 64'h0);
      read_reg(A_TX_CMD, value);
      report.check_equal({test_name, ": TX_CMD after the pulse"}, 64'(value), 64'h0);
      read_reg(A_CRC_POLY, value);
      report.check_equal({test_name, ": CRC_POLY after the pulse"}, 64'(value), 64'h3);
      read_reg(A_CRC_XOROUT, value);
      report.check_equal({test_name, ": CRC_XOROUT after the pulse"}, 64'(value), 64'h3F);
      read_reg(A_SCK, value);
      report.check_equal({test_name, ": SCK after the pulse"}, 64'(value),
                         64'(TB_CFG.sck_div_reset));
      read_reg(A_ERR_THR, value);
      report.check_equal({test_name, ": ERR_THR after the pulse"}, 64'(value),
                         64'(TB_CFG.err_thr_reset));
      read_reg(A_RES_STAT, value);
      report.check_equal({test_name, ": RES_STAT after the pulse"}, 64'(value), 64'h0);
      read_reg(A_RES_DATA_LO, value);
      report.check_equal({test_name, ": RES_DATA_LO after the pulse"}, 64'(value), 64'h0);
      // Normal operation again.
      apply_config();
      judged = frames_judged;
      send_frames(2, FAULT_NONE);
      expect_count("clean frames after the reset pulse", frames_judged - judged, 2);
      expect_count("clean frames flagged", clean_flagged, 0);
    endtask

    // The pins of the cycle that began at the edge_idx-th edge after the
    // reset pulse, as captured in its middle: still in reset (the block
    // leaves it at the second edge, its flops take their first edge at the
    // third).
    function void expect_pins_at_edge(int unsigned edge_idx);
      report.check(
          mid.cs_n === 1'b1 && mid.sck === 1'b0 && mid.mosi === 1'b0 &&
                       mid.irq === 1'b0 && mid.link_fault === 1'b0 && mid.res_valid === 1'b0 &&
                       mid.res === '0,
          $sformatf(
          "%s: the cycle after edge %0d after the reset pulse: pins not at their reset values",
          test_name,
          edge_idx
          ));
    endfunction

    task automatic run_directed(string name);
      case (name)
        "short_long": test_short_long();
        "sck_div4": test_sck_div4();
        "comp_limits": test_comp_limits();
        "trig_busy": test_trig_busy();
        "err_thr": test_err_thr();
        "crc_pos": test_crc_pos();
        "start_window": test_start_window();
        "torn": test_torn();
        "clamps": test_clamps();
        "bad_access": test_bad_access();
        "miss_cnt_write": test_miss_cnt_write();
        "res_crc_count": test_res_crc_count();
        "orphan_upset": test_orphan_upset();
        "reset_glitch": test_reset_glitch();
        default: report.error($sformatf("unknown test %s", name));
      endcase
    endtask

    // ------------------------------------------------------------------
    // The run
    // ------------------------------------------------------------------
    task automatic main();
      int unsigned seed;
      int unsigned num_episodes;
      int unsigned frames;
      longint unsigned watchdog_cycles;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test_name)) test_name = "random";
      if (!$value$plusargs("episodes=%d", num_episodes)) num_episodes = 40;
      if (!$value$plusargs("frames=%d", frames)) frames = 12;
      void'($urandom(seed));
      cfg.srandom(seed);
      run_id = $sformatf("+test=%s +seed=%0d", test_name, seed);
      watchdog_cycles = 20_000_000;
      fork
        drv.watchdog(watchdog_cycles);
      join_none
      vif.rst_n = 1'b0;
      vif.trig  = 1'b0;
      run(3);
      fork
        begin
          #3;
          vif.rst_n = 1'b1;
        end
      join_none
      rst_quiet_left = 4;
      while (rst_quiet_left > 0) tick();
      if (test_name == "random") begin
        for (int unsigned idx = 0; idx < num_episodes; idx++) episode(frames);
      end else begin
        run_directed(test_name);
      end
      traffic_on = 1'b0;
      stop_triggers();
      run(50);
      report.check(sensor.plan_underruns == 0, $sformatf(
                   "%s: %0d frames found no plan", test_name, sensor.plan_underruns));
      report.check(frames_judged > 0 || test_name inside {"clamps"}, $sformatf(
                   "%s: no frame judged", test_name));
      summary();
      print_targets();
      if (test_name == "random" && !$test$plusargs("no_cover")) void'(covered_all());
      report.finish($sformatf(" (%s, seed %0d)", test_name, seed));
    endtask
  endclass

endpackage
