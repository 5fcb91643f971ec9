// Environment of the qei top-level bench: per-cycle driver of the pins and
// the bus, the scoreboard against the model, random register programs and
// motion, reset in operation, the targets' ledgers and the directed corners.
package qei_top_pkg;

  typedef cmn_pkg::reg_req_t reg_req_t;
  typedef cmn_pkg::reg_rsp_t reg_rsp_t;
  typedef qei_tb_enc_pkg::slot_t slot_t;

  // Test configuration (bench qei_top): A idles high, a depth floor of 3
  // (the FILT clamp is exercised), MAX and UT_PERIOD reset values that the
  // bench sees.
  localparam qei_pkg::qei_cfg_t TEST_CFG = '{
      max_reset: 32'h0000_FFFF,
      ut_period_reset: 32'd1000,
      filt_presc_reset: 8'd1,
      filt_depth_reset: 5'd4,
      filt_depth_min: 5'd3,
      pin_idle: 3'b001
  };

  // A joint board's configuration (bench qei_top_board, built with
  // QEI_TB_BOARD_CFG): a 2,500-line encoder counted x4 wraps at 9,999, a
  // 100 us velocity period, a 50 ns filter from reset with a floor of four
  // samples, A and B pulled up. Its run list gives the reasons.
  localparam qei_pkg::qei_cfg_t BOARD_CFG = '{
      max_reset: 32'd9_999,
      ut_period_reset: 32'd40_000,
      filt_presc_reset: 8'd3,
      filt_depth_reset: 5'd5,
      filt_depth_min: 5'd4,
      pin_idle: 3'b011
  };

`ifdef QEI_TB_BOARD_CFG
  localparam qei_pkg::qei_cfg_t TB_CFG = BOARD_CFG;
  localparam string BENCH_NAME = "qei_top_board";
`else
  localparam qei_pkg::qei_cfg_t TB_CFG = TEST_CFG;
  localparam string BENCH_NAME = "qei_top";
`endif

  localparam int unsigned NUM_WORDS = qei_tb_model_pkg::NUM_REGS;
  localparam longint unsigned MATCH_SLACK = 2;
  // The reset pulse of test reset_glitch, in time units after a rising
  // edge: the clock is high for 5 and low for 5, so the pulse falls 1 into
  // the low phase and rises 2 later, before the next rising edge.
  localparam int unsigned GLITCH_FALL = 6;
  localparam int unsigned GLITCH_WIDTH = 2;

  // One count the targets expect or saw: the cycle and the direction.
  typedef struct {
    longint unsigned cycle;
    int dir;
    bit matched;
  } event_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } window_t;

  // One register program, drawn by the constraint solver (once a stretch:
  // randomize() is slow in this simulator, so the per-cycle traffic uses
  // $urandom). Target stretches constrain the program to the targets'
  // conditions: counting on, no index reset.
  class qei_prog;
    bit target_mode;
    rand bit [2:0] mode;
    rand bit x4_pref;
    rand bit [1:0] rmode;
    rand bit [7:0] presc;
    rand bit [3:0] depth;
    rand bit [1:0] max_kind;
    rand bit [31:0] max_value;
    rand bit [15:0] cmp_pw;
    rand bit [8:0] ut_period;
    rand bit [1:0] clk_ps;
    rand bit [1:0] edge_ps;
    rand bit [9:0] irq_en;
    rand bit [3:0] inv_swap;
    rand bit [2:0] gate;
    rand bit en;
    rand bit [3:0] en_roll;
    rand bit cmp_en;
    rand bit cmp_shd;
    rand bit ut_en;
    rand bit cap_en;
    rand bit arm;
    rand bit load;
    rand bit [4:0] load_value;
    rand bit [4:0] shadow_value;

    constraint c_mode {
      mode < 3'd6;
      (target_mode && x4_pref) -> mode == 3'd0;
    }
    constraint c_rmode {
      target_mode ->
      rmode inside {2'd0, 2'd3};
    }
    constraint c_presc {
      presc dist {
        8'd0 := 45,
        [8'd1 : 8'd3] :/ 45,
        [8'd4 : 8'd15] :/ 8,
        8'd255 := 2
      };
    }
    constraint c_depth {
      depth inside {[4'd0 : 4'd6], 4'd15};
      (presc == 8'd255) -> depth == 4'd0;
      (presc > 8'd3) -> depth <= 4'd3;
    }
    constraint c_enables {
      // Counting on in nine programs of ten, always in target stretches.
      en == (target_mode || en_roll != 4'd0);
      en_roll < 4'd10;
      cmp_en dist {
        1'b1 := 3,
        1'b0 := 1
      };
      ut_en dist {
        1'b1 := 3,
        1'b0 := 1
      };
      cap_en dist {
        1'b1 := 3,
        1'b0 := 1
      };
      inv_swap dist {
        4'd0 := 2,
        [4'd1 : 4'd15] :/ 1
      };
    }
    constraint c_values {
      cmp_pw <= 16'd30;
      ut_period <= 9'd400;
    }
  endclass

  // The test plan's cover points as covergroups, sampled from the model's
  // record of each cycle (the model equals the design in every compared
  // cycle) and counted in the coverage data file of a --coverage-user build
  // (make coverage); a build without it samples them and records nothing.
  class qei_cover;
    int cv_count;
    int cv_phase_mode;
    int cv_reset_kind;
    int cv_wrap;
    int cv_gate;
    int cv_blocked;
    int cv_cmp_wrap;
    int cv_capture;
    int cv_dir_to;
    int cv_dir_mode;

    // A count of each decoder mode in each direction it can take
    // ({mode, up}; UP and DOWN count one way only).
    covergroup cg_count;
      cp_count: coverpoint cv_count {
        bins x4_up = {1};
        bins x4_down = {0};
        bins x2_up = {3};
        bins x2_down = {2};
        bins x1_up = {5};
        bins x1_down = {4};
        bins dircnt_up = {7};
        bins dircnt_down = {6};
        bins up_mode = {9};
        bins down_mode = {10};
      }
    endgroup

    // A phase error in each quadrature mode.
    covergroup cg_phase_error;
      cp_mode: coverpoint cv_phase_mode {bins x4 = {0}; bins x2 = {1}; bins x1 = {2};}
    endgroup

    // A qualified index in each reset mode; FIRST_INDEX both as the first
    // index (it resets) and as a later one (it does not).
    covergroup cg_reset_mode;
      cp_kind: coverpoint cv_reset_kind {
        bins never = {0};
        bins index = {1};
        bins first_index_first = {2};
        bins first_index_later = {3};
        bins max_wrap = {4};
      }
    endgroup

    // A wrap both ways in each reset mode ({rmode, up}): at 2^32 - 1 in
    // NEVER, at MAX otherwise.
    covergroup cg_wrap;
      cp_wrap: coverpoint cv_wrap {
        bins never_up = {1};
        bins never_down = {0};
        bins index_up = {3};
        bins index_down = {2};
        bins first_index_up = {5};
        bins first_index_down = {4};
        bins max_wrap_up = {7};
        bins max_wrap_down = {6};
      }
    endgroup

    // The gating state of each index event, and a filtered Z rise that
    // the gate held back, in each A/B gating state.
    covergroup cg_gate;
      cp_gate: coverpoint cv_gate {
        bins ungated = {0};
        bins gate_a0_b0 = {4};
        bins gate_a0_b1 = {5};
        bins gate_a1_b0 = {6};
        bins gate_a1_b1 = {7};
      }
    endgroup

    covergroup cg_gate_blocked;
      cp_blocked: coverpoint cv_blocked {
        bins gate_a0_b0 = {4}; bins gate_a0_b1 = {5}; bins gate_a1_b0 = {6}; bins gate_a1_b1 = {7};
      }
    endgroup

    // A compare match at the wrap point, going up (MAX to 0) and down (0
    // to MAX), with the compare register written directly and through the
    // shadow.
    covergroup cg_cmp_wrap;
      cp_wrap: coverpoint cv_cmp_wrap {
        bins up_direct = {1}; bins down_direct = {0}; bins up_shadow = {3}; bins down_shadow = {2};
      }
    endgroup

    // Capture overflow: the timer saturating, a capture of a saturated
    // measurement, a capture in the saturation cycle itself; and a capture
    // that records a direction change.
    covergroup cg_capture;
      cp_kind: coverpoint cv_capture {
        bins saturated = {0};
        bins capture_with_ovf = {1};
        bins capture_at_saturation = {2};
        bins capture_with_dir_chg = {3};
      }
    endgroup

    // A direction change to each direction in each mode that can reverse.
    covergroup cg_dir_chg;
      cp_to: coverpoint cv_dir_to {bins to_down = {0}; bins to_up = {1};}
      cp_mode: coverpoint cv_dir_mode {
        bins x4 = {0}; bins x2 = {1}; bins x1 = {2}; bins dircnt = {3};
      }
      x_to_mode: cross cp_to, cp_mode;
    endgroup

    function new();
      cg_count = new();
      cg_phase_error = new();
      cg_reset_mode = new();
      cg_wrap = new();
      cg_gate = new();
      cg_gate_blocked = new();
      cg_cmp_wrap = new();
      cg_capture = new();
      cg_dir_chg = new();
    endfunction

    function void observe(qei_tb_model_pkg::cycle_cover_t cov);
      if (!cov.valid) return;
      if (cov.up || cov.dn) begin
        cv_count = 2 * int'(cov.count_mode) + int'(cov.up);
        cg_count.sample();
      end
      if (cov.perr) begin
        cv_phase_mode = int'(cov.count_mode);
        cg_phase_error.sample();
      end
      if (cov.idx_evt) begin
        case (cov.rmode)
          qei_tb_model_pkg::RMODE_NEVER: cv_reset_kind = 0;
          qei_tb_model_pkg::RMODE_INDEX: cv_reset_kind = 1;
          qei_tb_model_pkg::RMODE_FIRST: cv_reset_kind = cov.idx_seen ? 3 : 2;
          default: cv_reset_kind = 4;
        endcase
        cg_reset_mode.sample();
        cv_gate = cov.event_gate[0] ? 4 + int'({cov.event_gate[1], cov.event_gate[2]}) : 0;
        cg_gate.sample();
      end
      if (cov.ovf || cov.unf) begin
        cv_wrap = 2 * int'(cov.rmode) + int'(cov.ovf);
        cg_wrap.sample();
      end
      if (cov.z_blocked) begin
        cv_blocked = 4 + int'({cov.gate[1], cov.gate[2]});
        cg_gate_blocked.sample();
      end
      if (cov.match_after_ovf || cov.match_after_unf) begin
        cv_cmp_wrap = 2 * int'(cov.cmp_shd) + int'(cov.match_after_ovf);
        cg_cmp_wrap.sample();
      end
      if (cov.cap_sat) begin
        cv_capture = 0;
        cg_capture.sample();
      end
      if (cov.capture_ovf) begin
        cv_capture = 1;
        cg_capture.sample();
      end
      if (cov.capture_at_sat) begin
        cv_capture = 2;
        cg_capture.sample();
      end
      if (cov.capture_dchg) begin
        cv_capture = 3;
        cg_capture.sample();
      end
      if (cov.dir_chg) begin
        cv_dir_to   = int'(cov.up);
        cv_dir_mode = int'(cov.count_mode);
        cg_dir_chg.sample();
      end
    endfunction
  endclass

  class qei_env;
    virtual qei_tb_if vif;
    virtual cmn_bus_if bvif;
    cmn_tb_pkg::cmn_tb_report report;
    cmn_tb_pkg::cmn_bus_driver drv;
    qei_tb_model_pkg::qei_model model;
    qei_tb_enc_pkg::qei_enc_gen gen;
    qei_prog prog;
    qei_cover cover_points;

    reg_req_t bus_plan[$];
    longint unsigned cyc;
    int unsigned bus_rate;
    // Background traffic of the directed tests: reads only.
    bit bg_reads_only;
    bit pos_poll;
    reg_req_t last_req;
    qei_tb_enc_pkg::pins_t last_pins;
    // Reset in operation: cycles left low, edges left in the release.
    int unsigned rst_low_left;
    int unsigned rst_quiet_left;
    longint unsigned resets;
    int unsigned num_cycles;
    int unsigned seed_used;
    string test_name;
    // +trace_from= +trace_to=: one line a cycle for diagnosis.
    longint unsigned trace_from;
    longint unsigned trace_to;

    // Scoreboard figures.
    longint unsigned reads_compared;
    longint unsigned reads_equal;
    longint unsigned pos_reads;
    longint unsigned pos_equal;
    longint unsigned capture_reads;
    longint unsigned capture_equal;
    longint unsigned velocity_reads;
    longint unsigned velocity_equal;
    longint unsigned writes_compared;
    longint unsigned errors_compared;
    longint unsigned pin_checks;

    // Count targets, over the traced stretches.
    bit trace_on;
    bit trace_have_prev;
    bit [31:0] trace_prev_pos;
    event_t ideal[$];
    event_t seen[$];
    window_t glitch_windows[$];
    longint unsigned legal_total;
    longint unsigned legal_missed;
    longint unsigned extra_total;
    longint unsigned glitch_total;
    longint unsigned glitch_counted;
    longint unsigned trace_anomalies;
    int unsigned span_now;

    function new(virtual qei_tb_if vif_in, virtual cmn_bus_if bvif_in);
      qei_tb_model_pkg::model_cfg_t mcfg;
      vif = vif_in;
      bvif = bvif_in;
      report = new(BENCH_NAME);
      drv = new(bvif_in, report);
      mcfg.max_reset = TB_CFG.max_reset;
      mcfg.ut_period_reset = TB_CFG.ut_period_reset;
      mcfg.filt_presc_reset = TB_CFG.filt_presc_reset;
      mcfg.filt_depth_reset = int'(TB_CFG.filt_depth_reset);
      mcfg.filt_depth_min = int'(TB_CFG.filt_depth_min);
      mcfg.pin_idle = TB_CFG.pin_idle;
      model = new(mcfg);
      gen = new(span_of(model.filt));
      prog = new();
      cover_points = new();
      gen.phase = phase_of_idle();
      gen.z_level = qei_tb_model_pkg::pin_bit(TB_CFG.pin_idle, 2);
      cyc = 0;
      bus_rate = 30;
      bg_reads_only = 1'b0;
      pos_poll = 1'b0;
      last_req = '0;
      last_pins = '{
          a: qei_tb_model_pkg::pin_bit(TB_CFG.pin_idle, 0),
          b: qei_tb_model_pkg::pin_bit(TB_CFG.pin_idle, 1),
          z: qei_tb_model_pkg::pin_bit(TB_CFG.pin_idle, 2)
      };
      rst_low_left = 0;
      rst_quiet_left = 0;
      resets = 0;
      reads_compared = 0;
      reads_equal = 0;
      pos_reads = 0;
      pos_equal = 0;
      capture_reads = 0;
      capture_equal = 0;
      velocity_reads = 0;
      velocity_equal = 0;
      writes_compared = 0;
      errors_compared = 0;
      pin_checks = 0;
      trace_on = 1'b0;
      trace_have_prev = 1'b0;
      trace_prev_pos = '0;
      legal_total = 0;
      legal_missed = 0;
      extra_total = 0;
      glitch_total = 0;
      glitch_counted = 0;
      trace_anomalies = 0;
      span_now = span_of(model.filt);
    endfunction

    static function int unsigned span_of(bit [31:0] filt);
      return (int'(filt[7:0]) + 1) * (int'(filt[11:8]) + 1);
    endfunction

    static function logic [1:0] phase_of_idle();
      bit [1:0] idle_ab;
      idle_ab[1] = qei_tb_model_pkg::pin_bit(TB_CFG.pin_idle, 0);
      idle_ab[0] = qei_tb_model_pkg::pin_bit(TB_CFG.pin_idle, 1);
      for (int idx = 0; idx < 4; idx++) begin
        if (qei_tb_enc_pkg::phase_ab(2'(idx)) == idle_ab) return 2'(idx);
      end
      return 2'd0;
    endfunction

    static function reg_req_t rd(bit [11:0] addr);
      return cmn_tb_pkg::cmn_bus_driver::make_req(1'b0, addr);
    endfunction

    static function reg_req_t wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      return cmn_tb_pkg::cmn_bus_driver::make_req(1'b1, addr, data, strb);
    endfunction

    // ------------------------------------------------------------------
    // One cycle: pins and bus request for the coming edge, the edge, the
    // comparison of the cycle that ended there, then the model's edge.
    // ------------------------------------------------------------------
    task automatic tick();
      slot_t slot;
      reg_req_t req;
      reg_rsp_t rsp;
      bit rst_now;
      slot = gen.pop();
      vif.cb.enc <= {slot.pins.z, slot.pins.b, slot.pins.a};
      if (bus_plan.size() > 0) req = bus_plan.pop_front();
      else if (pos_poll) req = rd(qei_tb_model_pkg::A_POS);
      else if ($urandom_range(0, 99) < bus_rate) req = random_req();
      else req = '0;
      drv.check_rule = (rst_low_left == 0 && rst_quiet_left == 0);
      drv.drive_cycle(req, rsp);
      cyc++;
      rst_now = vif.cb.rst_n;
      if (!rst_now) model.reset();
      compare(rsp, vif.cb.irq, vif.cb.cmp);
      ledger(slot);
      if (cyc >= trace_from && cyc <= trace_to) begin
        $display(
            "TRACE %0d rst=%b req=%b%b %03h %08h %h pins=%b%b%b | pos=%0h cmp=%0h shd=%0h pend=%b eqp=%b cmp_o=%b left=%0d ctrl=%05h filt=%03h st=%03h up/dn=%b%b idx=%b",
            cyc, rst_now, req.valid, req.write, req.addr, req.wdata, req.wstrb, slot.pins.z,
            slot.pins.b, slot.pins.a, model.cnt.pos, model.cmp, model.shadow, model.cmp_pend,
            model.eq_prev, model.cmp_out, model.pulse_left, model.ctrl, model.filt, model.status,
            model.dec.up, model.dec.dn, model.idx_evt);
      end
      model.edge_step(rst_now, {slot.pins.z, slot.pins.b, slot.pins.a}, req.valid, req.write,
                      req.addr, req.wdata, req.wstrb);
      cover_points.observe(model.cov);
      last_req  = req;
      last_pins = slot.pins;
      schedule_reset();
    endtask

    task automatic run(int unsigned cycles);
      for (int unsigned idx = 0; idx < cycles; idx++) tick();
    endtask

    // Runs until the pin plan and the bus plan are empty.
    task automatic drain(int unsigned extra = 0);
      while (gen.pending() > 0 || bus_plan.size() > 0) tick();
      run(extra);
    endtask

    // Reset in operation: rst_ni falls and rises between edges, away from
    // them (asynchronous assertion), as the model expects at the next edge.
    function void request_reset(int unsigned low_cycles);
      rst_low_left = low_cycles;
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
          rst_quiet_left = 3;
        end
      end else if (rst_quiet_left > 0) begin
        rst_quiet_left--;
        if (rst_quiet_left == 0) drv.reset_seen();
      end
    endfunction

    // ------------------------------------------------------------------
    // Scoreboard
    // ------------------------------------------------------------------
    function void compare(reg_rsp_t rsp, logic irq, logic cmp);
      bit [11:0] word;
      string what;
      word = {last_req.addr[11:2], 2'b00};
      what = $sformatf("cycle %0d (%s)", cyc, test_name);
      report.check_equal({what, " rsp.valid"}, 64'(rsp.valid), 64'(model.rsp_valid));
      if (model.rsp_valid) begin
        report.check_equal($sformatf(
                           "%s rsp.error of the %s of 0x%03h",
                           what,
                           last_req.write ? "write" : "read ",
                           last_req.addr
                           ), 64'(rsp.error), 64'(model.rsp_error));
        report.check_equal($sformatf(
                           "%s rsp.rdata of the %s of 0x%03h",
                           what,
                           last_req.write ? "write" : "read ",
                           last_req.addr
                           ), 64'(rsp.rdata), 64'(model.rsp_rdata));
        if (model.rsp_error) errors_compared++;
        else if (last_req.write) writes_compared++;
        else begin
          bit equal;
          equal = rsp.rdata === model.rsp_rdata && rsp.valid === 1'b1 && rsp.error === 1'b0;
          reads_compared++;
          if (equal) reads_equal++;
          case (word)
            qei_tb_model_pkg::A_POS, qei_tb_model_pkg::A_IDX_POS, qei_tb_model_pkg::A_IDX_INFO: begin
              pos_reads++;
              if (equal) pos_equal++;
            end
            qei_tb_model_pkg::A_CAP: begin
              capture_reads++;
              if (equal) capture_equal++;
            end
            qei_tb_model_pkg::A_UT_POS, qei_tb_model_pkg::A_UT_DELTA: begin
              velocity_reads++;
              if (equal) velocity_equal++;
            end
            default: ;
          endcase
          if (trace_on && word == qei_tb_model_pkg::A_POS) trace_pos(rsp.rdata);
        end
      end
      report.check_equal({what, " irq_o"}, 64'(irq), 64'(model.irq));
      report.check_equal({what, " cmp_o"}, 64'(cmp), 64'(model.cmp_out));
      pin_checks++;
    endfunction

    // ------------------------------------------------------------------
    // Count targets: what the encoder meant against what the position did
    // ------------------------------------------------------------------
    function bit [1:0] logical_ab(qei_tb_enc_pkg::pins_t pins);
      bit ia;
      bit ib;
      ia = pins.a ^ model.ctrl[qei_tb_model_pkg::C_INV_A];
      ib = pins.b ^ model.ctrl[qei_tb_model_pkg::C_INV_B];
      return model.ctrl[qei_tb_model_pkg::C_SWAP] ? {ib, ia} : {ia, ib};
    endfunction

    // The slot just sampled at edge cyc: a step is due on POS at cycle
    // cyc + N x P + 4 (Architecture, Latency), a glitch must leave POS alone.
    function void ledger(slot_t slot);
      bit [2:0] decoded;
      event_t item;
      if (!trace_on) return;
      if (slot.mark == qei_tb_enc_pkg::MARK_STEP ||
          slot.mark == qei_tb_enc_pkg::MARK_PHASE_ERROR) begin
        decoded =
            qei_tb_model_pkg::decode(logical_ab(last_pins), logical_ab(slot.pins), model.mode());
        if (decoded[2] || decoded[1]) begin
          item.cycle = cyc + longint'(span_now) + 4;
          item.dir = decoded[2] ? 1 : -1;
          item.matched = 1'b0;
          ideal.push_back(item);
          legal_total++;
        end
      end
      if (slot.mark == qei_tb_enc_pkg::MARK_GLITCH && !slot.pins.z != !last_pins.z) begin
        // A Z glitch is judged by the model only; A and B glitches here.
      end else if (slot.mark == qei_tb_enc_pkg::MARK_GLITCH) begin
        window_t window;
        window.first = cyc;
        window.last  = cyc + 2 * longint'(span_now) + 10;
        glitch_windows.push_back(window);
        glitch_total++;
      end
    endfunction

    function bit [31:0] wrap_top();
      return (model.rmode() == qei_tb_model_pkg::RMODE_NEVER) ? 32'hFFFF_FFFF : model.max;
    endfunction

    // A POS read of the traced stretch (the value of cycle cyc - 1).
    function void trace_pos(bit [31:0] pos);
      int dir;
      bit [31:0] top;
      top = wrap_top();
      if (trace_have_prev && pos != trace_prev_pos) begin
        dir = 0;
        if (trace_prev_pos == top && pos == 0) dir = 1;
        else if (trace_prev_pos == 0 && pos == top) dir = -1;
        else if (pos == trace_prev_pos + 32'd1) dir = 1;
        else if (pos == trace_prev_pos - 32'd1) dir = -1;
        if (dir == 0) begin
          trace_anomalies++;
          report.error(
              $sformatf(
              "cycle %0d: POS jumped from 0x%0h to 0x%0h in one cycle", cyc, trace_prev_pos, pos));
        end else begin
          event_t item;
          item.cycle = cyc - 1;
          item.dir = dir;
          item.matched = 1'b0;
          seen.push_back(item);
        end
      end
      trace_prev_pos  = pos;
      trace_have_prev = 1'b1;
    endfunction

    // Pairs expected and seen counts (same direction, within MATCH_SLACK
    // cycles of the specified latency), then scores the stretch.
    function void close_trace();
      int unsigned start;
      start = 0;
      foreach (ideal[idx]) begin
        for (int unsigned jdx = start; jdx < seen.size(); jdx++) begin
          if (seen[jdx].matched) continue;
          if (seen[jdx].cycle + MATCH_SLACK < ideal[idx].cycle) begin
            start = jdx + 1;
            continue;
          end
          if (seen[jdx].cycle > ideal[idx].cycle + MATCH_SLACK) break;
          if (seen[jdx].dir == ideal[idx].dir) begin
            seen[jdx].matched  = 1'b1;
            ideal[idx].matched = 1'b1;
            break;
          end
        end
        if (!ideal[idx].matched) begin
          legal_missed++;
          report.error($sformatf(
                       "%s: a legal transition due on POS in cycle %0d (dir %0d) was not counted",
                       test_name,
                       ideal[idx].cycle,
                       ideal[idx].dir
                       ));
        end
      end
      foreach (seen[jdx]) begin
        if (!seen[jdx].matched) begin
          extra_total++;
          report.error($sformatf(
                       "%s: an extra count on POS in cycle %0d (dir %0d)",
                       test_name,
                       seen[jdx].cycle,
                       seen[jdx].dir
                       ));
        end
      end
      foreach (glitch_windows[gdx]) begin
        bit hit;
        hit = 1'b0;
        foreach (seen[jdx]) begin
          if (!seen[jdx].matched && seen[jdx].cycle >= glitch_windows[gdx].first &&
              seen[jdx].cycle <= glitch_windows[gdx].last)
            hit = 1'b1;
        end
        if (hit) glitch_counted++;
      end
      ideal.delete();
      seen.delete();
      glitch_windows.delete();
      trace_on = 1'b0;
      trace_have_prev = 1'b0;
    endfunction

    // ------------------------------------------------------------------
    // Random register traffic
    // ------------------------------------------------------------------
    function bit [3:0] pick_strobe();
      case ($urandom_range(
          0, 9
      ))
        0: return 4'($urandom_range(0, 15));
        1: return 4'd0;
        default: return 4'hF;
      endcase
    endfunction

    function bit [11:0] mapped_addr(int unsigned word);
      return {10'(word), 2'($urandom_range(0, 3))};
    endfunction

    function bit [31:0] random_ctrl(bit keep_running);
      bit [31:0] value;
      value = $urandom() & qei_tb_model_pkg::CTRL_MASK;
      value[qei_tb_model_pkg::C_MODE+:3] = 3'($urandom_range(0, 5));
      if (keep_running || $urandom_range(0, 9) != 0) value[qei_tb_model_pkg::C_EN] = 1'b1;
      if ($urandom_range(0, 3) != 0) value[qei_tb_model_pkg::C_CMP_EN] = 1'b1;
      if ($urandom_range(0, 3) != 0) value[qei_tb_model_pkg::C_UT_EN] = 1'b1;
      if ($urandom_range(0, 3) != 0) value[qei_tb_model_pkg::C_CAP_EN] = 1'b1;
      if ($urandom_range(0, 2) != 0) value[qei_tb_model_pkg::C_INV_A+:4] = '0;
      return value;
    endfunction

    function bit [31:0] random_filt();
      bit [31:0] value;
      value = '0;
      case ($urandom_range(
          0, 9
      ))
        0: value[7:0] = 8'($urandom_range(4, 15));
        1, 2, 3: value[7:0] = 8'd0;
        default: value[7:0] = 8'($urandom_range(0, 3));
      endcase
      value[11:8] = 4'($urandom_range(0, value[7:0] > 3 ? 3 : 9));
      return value;
    endfunction

    function bit [31:0] near_pos();
      return model.cnt.pos + 32'($urandom_range(0, 12)) - 32'd6;
    endfunction

    function reg_req_t random_req();
      int unsigned roll;
      roll = $urandom_range(0, 99);
      if (bg_reads_only) return rd(mapped_addr($urandom_range(0, NUM_WORDS - 1)));
      if (roll < 35) return rd(mapped_addr($urandom_range(0, NUM_WORDS - 1)));
      if (roll < 48) return rd(mapped_addr(5));
      if (roll < 52) return rd(12'($urandom_range(NUM_WORDS * 4, 12'hFFF)));
      if (roll < 55)
        return wr(12'($urandom_range(NUM_WORDS * 4, 12'hFFF)), $urandom(), pick_strobe());
      if (roll < 59) begin
        bit [11:0] ro_regs[8];
        ro_regs = '{
            qei_tb_model_pkg::A_CMP,
            qei_tb_model_pkg::A_IDX_POS,
            qei_tb_model_pkg::A_IDX_INFO,
            qei_tb_model_pkg::A_UT_POS,
            qei_tb_model_pkg::A_UT_DELTA,
            qei_tb_model_pkg::A_CAP,
            qei_tb_model_pkg::A_STATE,
            qei_tb_model_pkg::A_ID
        };
        return wr(ro_regs[$urandom_range(0, 7)], $urandom(), pick_strobe());
      end
      if (roll < 62) begin
        bit [31:0] value;
        value = random_ctrl(1'b1);
        value[qei_tb_model_pkg::C_MODE+:3] = 3'($urandom_range(6, 7));
        return wr(qei_tb_model_pkg::A_CTRL, value, $urandom_range(0, 1) != 0 ? 4'hF : 4'h1);
      end
      if (roll < 70) return wr(qei_tb_model_pkg::A_STATUS, $urandom(), pick_strobe());
      if (roll < 75) return wr(qei_tb_model_pkg::A_POS, near_pos(), pick_strobe());
      if (roll < 81) return wr(qei_tb_model_pkg::A_CMP_SHADOW, near_pos(), pick_strobe());
      if (roll < 84) return wr(qei_tb_model_pkg::A_CMD, $urandom(), pick_strobe());
      if (roll < 87) return wr(qei_tb_model_pkg::A_CTRL, random_ctrl(1'b1), pick_strobe());
      if (roll < 89) return wr(qei_tb_model_pkg::A_FILT, random_filt(), pick_strobe());
      if (roll < 91) return wr(qei_tb_model_pkg::A_IRQ_EN, $urandom(), pick_strobe());
      if (roll < 93) return wr(qei_tb_model_pkg::A_MAX, 32'($urandom_range(3, 300)), pick_strobe());
      if (roll < 95)
        return wr(qei_tb_model_pkg::A_CMP_PW, 32'($urandom_range(0, 40)), pick_strobe());
      if (roll < 97)
        return wr(qei_tb_model_pkg::A_UT_PERIOD, 32'($urandom_range(0, 200)), pick_strobe());
      return wr(qei_tb_model_pkg::A_CAP_CTRL, $urandom() & 32'h0000_0303, pick_strobe());
    endfunction

    // A whole random program, CTRL last; returns the filter span it sets.
    function int unsigned plan_program(bit target_mode);
      bit [31:0] filt;
      bit [31:0] ctrl;
      bit [31:0] max;
      int unsigned depth;
      prog.target_mode = target_mode;
      if (prog.randomize() == 0) report.error("the register program could not be randomized");
      filt  = {20'd0, prog.depth, prog.presc};
      depth = int'(prog.depth);
      if (depth < int'(TB_CFG.filt_depth_min) - 1) depth = int'(TB_CFG.filt_depth_min) - 1;
      gen.steps_per_rev = $urandom_range(8, 48);
      gen.angle = 0;
      gen.index_step = $urandom_range(0, gen.steps_per_rev - 1);
      gen.index_width_kind = $urandom_range(0, 4);
      gen.index_enabled = $urandom_range(0, 4) != 0;
      case (prog.max_kind)
        2'd0: max = 32'hFFFF_FFFF;
        2'd1: max = prog.max_value;
        2'd2: max = 32'(prog.max_value[5:0]) + 32'd3;
        default: max = 32'(gen.steps_per_rev * 4 - 1);
      endcase
      ctrl = '0;
      ctrl[qei_tb_model_pkg::C_EN] = prog.en;
      ctrl[qei_tb_model_pkg::C_MODE+:3] = prog.mode;
      ctrl[qei_tb_model_pkg::C_RMODE+:2] = prog.rmode;
      ctrl[qei_tb_model_pkg::C_INV_A+:4] = prog.inv_swap;
      ctrl[qei_tb_model_pkg::C_GATE_EN+:3] = prog.gate;
      ctrl[qei_tb_model_pkg::C_CMP_EN] = prog.cmp_en;
      ctrl[qei_tb_model_pkg::C_CMP_SHD] = prog.cmp_shd;
      ctrl[qei_tb_model_pkg::C_UT_EN] = prog.ut_en;
      ctrl[qei_tb_model_pkg::C_CAP_EN] = prog.cap_en;
      bus_plan.push_back(wr(qei_tb_model_pkg::A_CTRL, 32'd0));
      bus_plan.push_back(wr(qei_tb_model_pkg::A_FILT, filt));
      bus_plan.push_back(wr(qei_tb_model_pkg::A_MAX, max));
      bus_plan.push_back(wr(qei_tb_model_pkg::A_CMP_PW, 32'(prog.cmp_pw)));
      bus_plan.push_back(wr(qei_tb_model_pkg::A_UT_PERIOD, 32'(prog.ut_period)));
      bus_plan.push_back(
          wr(qei_tb_model_pkg::A_CAP_CTRL, {20'd0, 2'd0, prog.edge_ps, 6'd0, prog.clk_ps}));
      bus_plan.push_back(wr(qei_tb_model_pkg::A_IRQ_EN, 32'(prog.irq_en)));
      bus_plan.push_back(wr(qei_tb_model_pkg::A_STATUS, 32'h3FF));
      if (prog.arm) bus_plan.push_back(wr(qei_tb_model_pkg::A_CMD, 32'd1));
      if (prog.load) bus_plan.push_back(wr(qei_tb_model_pkg::A_POS, 32'(prog.load_value)));
      bus_plan.push_back(wr(qei_tb_model_pkg::A_CMP_SHADOW, 32'(prog.shadow_value)));
      bus_plan.push_back(wr(qei_tb_model_pkg::A_CTRL, ctrl));
      return (int'(prog.presc) + 1) * (depth + 1);
    endfunction

    // ------------------------------------------------------------------
    // Motion plans
    // ------------------------------------------------------------------
    // clean: every state lasts at least N x P + 2 clocks and every glitch is
    // shorter than N x P (the targets' conditions); otherwise anything.
    function void plan_motion(int unsigned budget, bit clean);
      int unsigned floor;
      int unsigned span;
      bit forward;
      span = gen.span;
      floor = gen.min_dwell();
      forward = $urandom_range(0, 1) != 0;
      while (gen.pending() < budget) begin
        int unsigned roll;
        roll = $urandom_range(0, 99);
        if (roll < 30) begin
          // Speed ramp, faster or slower, with jitter; mostly near the
          // fastest in-spec speed.
          if ($urandom_range(0, 2) == 0) begin
            gen.ramp(forward, $urandom_range(3, 30), $urandom_range(floor, 4 * floor + 20),
                     $urandom_range(floor, 3 * floor), $urandom_range(0, span / 2 + 1), floor);
          end else begin
            gen.ramp(forward, $urandom_range(10, 60), $urandom_range(floor, floor + span + 4),
                     floor, $urandom_range(0, span / 2 + 1), floor);
          end
        end else if (roll < 42) begin
          // Reversal.
          forward = ~forward;
          gen.ramp(forward, $urandom_range(1, 12), floor + $urandom_range(0, span),
                   floor + $urandom_range(0, span), 1, floor);
        end else if (roll < 52) begin
          // Stop at an edge: the line chatters there.
          gen.chatter($urandom_range(2, 9), floor, $urandom_range(floor, 4 * floor));
        end else if (roll < 60) begin
          gen.hold($urandom_range(1, 5 * floor));
        end else if (roll < 78) begin
          // Glitch shorter than the filter on A, B or Z.
          if (span > 1) begin
            gen.glitch($urandom_range(0, 2), $urandom_range(0, 1) != 0 ? span - 1 : $urandom_range(
                       1, span - 1), floor, floor);
          end
        end else if (roll < 86 && !clean) begin
          // Pulse at least as long as the filter (two real edges).
          gen.glitch($urandom_range(0, 2), $urandom_range(span, 2 * span + 2), floor, floor);
        end else if (roll < 92 && !clean) begin
          gen.phase_error($urandom_range(floor, 2 * floor));
        end else if (!clean) begin
          // Faster than the filter allows: outside the targets.
          gen.ramp(forward, $urandom_range(2, 10), $urandom_range(1, floor), $urandom_range(1, floor
                   ), 0, 1);
        end else begin
          gen.step(forward, floor);
        end
      end
    endfunction

    // ------------------------------------------------------------------
    // Phases
    // ------------------------------------------------------------------
    task automatic settle();
      // Long enough for any filter the random programs set to go quiet.
      gen.hold(4 * span_now + 20);
      drain();
    endtask

    // The targets' stretch: fixed program, clean motion, POS every cycle.
    task automatic target_phase(int unsigned budget);
      span_now = plan_program(1'b1);
      if ($test$plusargs("phase_info")) begin
        $display("PHASE target cycle %0d span %0d budget %0d legal so far %0d steps %0d", cyc,
                 span_now, budget, legal_total, gen.legal_steps);
      end
      bus_rate = 0;
      drain();
      gen.span = span_now;
      gen.hold(2 * span_now + 20);
      drain();
      trace_on = 1'b1;
      pos_poll = 1'b1;
      plan_motion(budget, 1'b1);
      gen.hold(2 * span_now + 20);
      drain();
      pos_poll = 1'b0;
      run(2);
      close_trace();
    endtask

    // Everything at once: random program, random motion, random traffic,
    // resets in operation now and then.
    task automatic random_phase(int unsigned budget);
      int unsigned reset_at;
      span_now = plan_program(1'b0);
      bus_rate = $urandom_range(10, 70);
      gen.span = span_now;
      plan_motion(budget, 1'b0);
      reset_at = ($urandom_range(0, 5) == 0) ? $urandom_range(1, budget) : 0;
      for (int unsigned idx = 0; gen.pending() > 0 || bus_plan.size() > 0; idx++) begin
        if (reset_at != 0 && idx == reset_at) begin
          request_reset($urandom_range(1, 4));
          bus_plan.delete();
        end
        tick();
        // A reset programs the block back to its reset values.
        if (reset_at != 0 && idx == reset_at + 8) span_now = span_of(model.filt);
      end
      bus_rate = 0;
      settle();
    endtask

    // ------------------------------------------------------------------
    // Directed corners
    // ------------------------------------------------------------------
    task automatic write_now(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bus_plan.push_back(wr(addr, data, strb));
    endtask

    // A quiet program: CTRL off, FILT, MAX, then the given CTRL; drained.
    task automatic program_block(bit [31:0] ctrl, bit [31:0] filt, bit [31:0] max);
      int unsigned depth;
      write_now(qei_tb_model_pkg::A_CTRL, 32'd0);
      write_now(qei_tb_model_pkg::A_FILT, filt);
      write_now(qei_tb_model_pkg::A_MAX, max);
      write_now(qei_tb_model_pkg::A_STATUS, 32'h3FF);
      write_now(qei_tb_model_pkg::A_CTRL, ctrl);
      depth = int'(filt[11:8]);
      if (depth < int'(TB_CFG.filt_depth_min) - 1) depth = int'(TB_CFG.filt_depth_min) - 1;
      span_now = (int'(filt[7:0]) + 1) * (depth + 1);
      gen.span = span_now;
      drain(2 * span_now + 8);
    endtask

    // A hand-computed value against the model (the model is compared with
    // the design at every read, so this ties both to the specification).
    function void expect_value(string what, bit [11:0] addr, bit [31:0] mask, bit [31:0] want);
      report.check_equal($sformatf("%s: %s (hand-computed)", test_name, what), 64'(model.read_reg(
                         addr) & mask), 64'(want & mask));
    endfunction

    function void expect_hit(string what, longint unsigned count, longint unsigned at_least = 1);
      report.check(count >= at_least, $sformatf(
                   "%s: corner not reached: %s (%0d, need %0d)", test_name, what, count, at_least));
    endfunction

    function bit [31:0] ctrl_of(bit [2:0] mode, bit [1:0] rmode, bit [31:0] extra = 0);
      bit [31:0] value;
      value = extra;
      value[qei_tb_model_pkg::C_EN] = 1'b1;
      value[qei_tb_model_pkg::C_MODE+:3] = mode;
      value[qei_tb_model_pkg::C_RMODE+:2] = rmode;
      return value;
    endfunction

    task automatic steps(bit forward, int unsigned count, int unsigned dwell);
      for (int unsigned idx = 0; idx < count; idx++) gen.step(forward, dwell);
    endtask

    // Wrap at MAX both ways, and at 2^32 - 1 in NEVER.
    task automatic test_wrap();
      longint unsigned ovf0;
      longint unsigned unf0;
      ovf0 = model.hits.overflows;
      unf0 = model.hits.underflows;
      pos_poll = 1'b1;
      program_block(ctrl_of(qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_MAX_WRAP), 32'h200,
                    32'd5);
      pos_poll = 1'b0;
      write_now(qei_tb_model_pkg::A_POS, 32'd0);
      drain(4);
      pos_poll = 1'b1;
      steps(1'b1, 14, span_now + 6);
      drain(span_now + 8);
      expect_value("14 counts up from 0 with MAX 5", qei_tb_model_pkg::A_POS, '1, 32'd2);
      expect_value("OVF set", qei_tb_model_pkg::A_STATUS, 32'h8, 32'h8);
      steps(1'b0, 14, span_now + 6);
      drain(span_now + 8);
      expect_value("14 counts down from 2 with MAX 5", qei_tb_model_pkg::A_POS, '1, 32'd0);
      expect_value("UNF set", qei_tb_model_pkg::A_STATUS, 32'h10, 32'h10);
      pos_poll = 1'b0;
      program_block(ctrl_of(qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_NEVER), 32'h200,
                    32'd5);
      write_now(qei_tb_model_pkg::A_POS, 32'hFFFF_FFFE);
      drain(4);
      pos_poll = 1'b1;
      steps(1'b1, 3, span_now + 4);
      drain(span_now + 8);
      expect_value("3 up from 2^32 - 2 in NEVER", qei_tb_model_pkg::A_POS, '1, 32'd1);
      steps(1'b0, 3, span_now + 4);
      drain(span_now + 8);
      expect_value("3 down from 1 in NEVER", qei_tb_model_pkg::A_POS, '1, 32'hFFFF_FFFE);
      pos_poll = 1'b0;
      expect_hit("overflows", model.hits.overflows - ovf0, 3);
      expect_hit("underflows", model.hits.underflows - unf0, 3);
    endtask

    // The qualified index in the cycle the count wraps at MAX (both ways),
    // with an index reset (INDEX) and without (MAX_WRAP).
    task automatic test_idx_max();
      longint unsigned both0;
      bit [1:0] gate_ab;
      bit [31:0] extra;
      both0 = model.hits.idx_with_wrap;
      for (int pass = 0; pass < 4; pass++) begin
        gen.steps_per_rev = 4;
        gen.angle = 0;
        gen.index_step = $urandom_range(0, 3);
        gen.index_width_kind = 1;
        gen.index_enabled = 1'b1;
        // The A/B state the index sits in, as the block sees it.
        gate_ab = qei_tb_enc_pkg::phase_ab(gen.phase + 2'(gen.index_step) - 2'(gen.angle));
        extra = '0;
        extra[qei_tb_model_pkg::C_GATE_EN] = 1'b1;
        extra[qei_tb_model_pkg::C_GATE_A] = gate_ab[1];
        extra[qei_tb_model_pkg::C_GATE_B] = gate_ab[0];
        program_block(ctrl_of(
                      qei_tb_model_pkg::MODE_X4,
                      (pass % 2 == 0) ? qei_tb_model_pkg::RMODE_INDEX :
                            qei_tb_model_pkg::RMODE_MAX_WRAP,
                      extra
                      ), 32'h201, 32'd3);
        bus_rate = 40;
        for (int unsigned load = 0; load < 4; load++) begin
          write_now(qei_tb_model_pkg::A_POS, 32'(load));
          steps(pass < 2, 12, span_now + 5);
          drain(span_now + 8);
          steps(pass >= 2, 12, span_now + 5);
          drain(span_now + 8);
        end
        bus_rate = 0;
        bus_plan.push_back(rd(qei_tb_model_pkg::A_IDX_POS));
        bus_plan.push_back(rd(qei_tb_model_pkg::A_IDX_INFO));
        drain(2);
      end
      gen.index_enabled = 1'b0;
      expect_hit("index event in the cycle of a wrap at MAX", model.hits.idx_with_wrap - both0, 2);
    endtask

    // POS writes at every offset from a count: the write in the count's
    // cycle, the load in the count's cycle, and a load against an index reset.
    task automatic test_load_count();
      longint unsigned lc0;
      longint unsigned wc0;
      longint unsigned lr0;
      lc0 = model.hits.load_with_count;
      wc0 = model.hits.write_with_count;
      lr0 = model.hits.load_with_idx_reset;
      gen.steps_per_rev = 2;
      gen.angle = 0;
      gen.index_step = 0;
      gen.index_width_kind = 1;
      gen.index_enabled = 1'b1;
      program_block(ctrl_of(qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_INDEX), 32'h200,
                    32'd1000);
      // An odd number of offsets a repetition: the index comes every
      // other step, so each offset meets it in one of the repetitions
      // whatever the filter span.
      for (int unsigned rep = 0; rep < 3; rep++) begin
        for (int unsigned offset = 0; offset < ((span_now + 10) | 1); offset++) begin
          gen.step(rep != 1, span_now + 12);
          for (int unsigned idx = 0; idx < offset; idx++) bus_plan.push_back('0);
          write_now(qei_tb_model_pkg::A_POS, $urandom_range(0, 2000), (rep == 2) ? 4'h1 : 4'hF);
          bus_plan.push_back(rd(qei_tb_model_pkg::A_POS));
          bus_plan.push_back(rd(qei_tb_model_pkg::A_POS));
          bus_plan.push_back(rd(qei_tb_model_pkg::A_POS));
          drain(2);
        end
      end
      gen.index_enabled = 1'b0;
      expect_hit("load applied in a cycle with a count", model.hits.load_with_count - lc0);
      expect_hit("POS write in a cycle with a count", model.hits.write_with_count - wc0);
      expect_hit("load against an index reset", model.hits.load_with_idx_reset - lr0);
    endtask

    // Compare matches at the wrap point: MAX to 0 with CMP 0, 0 to MAX with
    // CMP = MAX, directly and through the shadow.
    task automatic test_cmp_wrap();
      longint unsigned mw0;
      bit [31:0] extra;
      mw0 = model.hits.match_at_wrap;
      for (int shd = 0; shd < 2; shd++) begin
        extra = '0;
        extra[qei_tb_model_pkg::C_CMP_EN] = 1'b1;
        program_block(ctrl_of(qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_MAX_WRAP, extra),
                      32'h200, 32'd7);
        write_now(qei_tb_model_pkg::A_CMP_PW, 32'd3);
        write_now(qei_tb_model_pkg::A_CMP_SHADOW, 32'd0);
        write_now(qei_tb_model_pkg::A_POS, 32'd5);
        if (shd == 1) begin
          // From now on compare writes wait in the shadow for a match.
          extra[qei_tb_model_pkg::C_CMP_SHD] = 1'b1;
          write_now(qei_tb_model_pkg::A_CTRL, ctrl_of(
                    qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_MAX_WRAP, extra));
          write_now(qei_tb_model_pkg::A_CMP_SHADOW, 32'd7);
        end
        drain(4);
        pos_poll = 1'b1;
        steps(1'b1, 6, span_now + 8);
        drain(span_now + 8);
        expect_value("6 up from 5 with MAX 7", qei_tb_model_pkg::A_POS, '1, 32'd3);
        expect_value("match at MAX to 0", qei_tb_model_pkg::A_STATUS, 32'h20, 32'h20);
        pos_poll = 1'b0;
        if (shd == 0) write_now(qei_tb_model_pkg::A_CMP_SHADOW, 32'd7);
        write_now(qei_tb_model_pkg::A_STATUS, 32'h20);
        drain(2);
        expect_value("CMP holds MAX", qei_tb_model_pkg::A_CMP, '1, 32'd7);
        pos_poll = 1'b1;
        steps(1'b0, 6, span_now + 8);
        drain(span_now + 8);
        expect_value("6 down from 3 with MAX 7", qei_tb_model_pkg::A_POS, '1, 32'd5);
        expect_value("match at 0 to MAX", qei_tb_model_pkg::A_STATUS, 32'h20, 32'h20);
        pos_poll = 1'b0;
      end
      expect_hit("compare match at the wrap point", model.hits.match_at_wrap - mw0, 4);
    endtask

    // Unit-timer periods of one and zero (a timeout every cycle), then two.
    task automatic test_ut_one();
      longint unsigned to0;
      longint unsigned cyc0;
      bit [31:0] extra;
      int unsigned periods[3];
      longint unsigned every;
      periods = '{1, 0, 2};
      extra = '0;
      extra[qei_tb_model_pkg::C_UT_EN] = 1'b1;
      foreach (periods[pdx]) begin
        write_now(qei_tb_model_pkg::A_UT_PERIOD, 32'(periods[pdx]));
        program_block(ctrl_of(qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_NEVER, extra),
                      32'h200, 32'd100);
        to0  = model.hits.timeouts;
        cyc0 = cyc;
        gen.ramp(1'b1, 10, span_now + 2, span_now + 8, 1, span_now + 2);
        gen.ramp(1'b0, 6, span_now + 2, span_now + 2, 0, span_now + 2);
        while (gen.pending() > 0) begin
          bus_plan.push_back(rd(qei_tb_model_pkg::A_UT_POS));
          bus_plan.push_back(rd(qei_tb_model_pkg::A_UT_DELTA));
          tick();
          tick();
        end
        drain(4);
        every = (periods[pdx] == 0) ? 64'd1 : 64'(periods[pdx]);
        expect_hit($sformatf("a timeout every %0d cycles with UT_PERIOD %0d", every, periods[pdx]),
                   model.hits.timeouts - to0, (cyc - cyc0) / every - 2);
      end
    endtask

    // The capture timer saturates between two counts (k = 0: 65,535 ticks).
    task automatic test_cap_ovf();
      longint unsigned sat0;
      longint unsigned cov0;
      longint unsigned at_sat0;
      bit [31:0] extra;
      sat0 = model.hits.capture_sat;
      cov0 = model.hits.captures_with_ovf;
      extra = '0;
      extra[qei_tb_model_pkg::C_CAP_EN] = 1'b1;
      write_now(qei_tb_model_pkg::A_CAP_CTRL, 32'h0000_0000);
      program_block(ctrl_of(qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_NEVER, extra),
                    32'h200, 32'd100);
      steps(1'b1, 1, 70000);
      steps(1'b1, 1, span_now + 10);
      drain(span_now + 8);
      bus_plan.push_back(rd(qei_tb_model_pkg::A_CAP));
      bus_plan.push_back(rd(qei_tb_model_pkg::A_STATUS));
      drain(2);
      expect_value("CAP after a saturated measurement", qei_tb_model_pkg::A_CAP, 32'h0001_FFFF,
                   32'h0001_FFFF);
      expect_value("CAP_OVF set", qei_tb_model_pkg::A_STATUS, 32'h100, 32'h100);
      // A count in the very cycle the timer saturates: the capture takes
      // the saturation with it (Simultaneous events). The count reaches the
      // capture N x P + 3 cycles after its pin edge is sampled; offsets
      // around that put it one or two cycles before, at and after.
      at_sat0 = model.hits.capture_at_sat;
      for (int offset = -2; offset <= 2; offset++) begin
        int unsigned lead;
        lead = span_now + 3 + 1;
        while (model.tmr != 16'(32'hFFFF - lead + offset)) tick();
        gen.step(1'b1, span_now + 10);
        drain(span_now + 8);
        bus_plan.push_back(rd(qei_tb_model_pkg::A_CAP));
        bus_plan.push_back(rd(qei_tb_model_pkg::A_STATUS));
        bus_plan.push_back(wr(qei_tb_model_pkg::A_STATUS, 32'h180));
        drain(2);
        if ($test$plusargs("phase_info")) begin
          $display("offset %0d: captures at saturation %0d", offset, model.hits.capture_at_sat);
        end
      end
      expect_hit("capture in the cycle of saturation", model.hits.capture_at_sat - at_sat0);
      // Then ordinary captures with both prescalers on.
      write_now(qei_tb_model_pkg::A_CAP_CTRL, 32'h0000_0102);
      drain(2);
      gen.ramp(1'b1, 20, 3 * span_now, span_now + 2, 2, span_now + 2);
      gen.ramp(1'b0, 10, span_now + 2, 2 * span_now, 2, span_now + 2);
      bus_rate = 50;
      drain(span_now + 8);
      bus_rate = 0;
      expect_hit("capture timer saturated", model.hits.capture_sat - sat0);
      expect_hit("capture with overflow", model.hits.captures_with_ovf - cov0);
    endtask

    // Every bad access: each unmapped word read and written, each read-only
    // register written with every strobe, reserved MODE codes, and requests
    // during a reset (no response).
    task automatic test_bad_bus();
      longint unsigned err0;
      longint unsigned want;
      bit [11:0] ro_regs[8];
      bit [31:0] value;
      err0 = model.hits.bus_errors;
      want = 0;
      bus_rate = 0;
      for (int unsigned word = NUM_WORDS; word < 1024; word++) begin
        bus_plan.push_back(rd({10'(word), 2'($urandom_range(0, 3))}));
        bus_plan.push_back(wr({10'(word), 2'($urandom_range(0, 3))}, $urandom(), 4'($urandom())));
        want += 2;
        if (bus_plan.size() > 64) drain();
      end
      ro_regs = '{
          qei_tb_model_pkg::A_CMP,
          qei_tb_model_pkg::A_IDX_POS,
          qei_tb_model_pkg::A_IDX_INFO,
          qei_tb_model_pkg::A_UT_POS,
          qei_tb_model_pkg::A_UT_DELTA,
          qei_tb_model_pkg::A_CAP,
          qei_tb_model_pkg::A_STATE,
          qei_tb_model_pkg::A_ID
      };
      foreach (ro_regs[rdx]) begin
        for (int unsigned strb = 0; strb < 16; strb++) begin
          bus_plan.push_back(wr(ro_regs[rdx], $urandom(), 4'(strb)));
          want++;
        end
      end
      for (int unsigned code = 6; code < 8; code++) begin
        value = random_ctrl(1'b1);
        value[qei_tb_model_pkg::C_MODE+:3] = 3'(code);
        bus_plan.push_back(wr(qei_tb_model_pkg::A_CTRL, value, 4'hF));
        bus_plan.push_back(wr(qei_tb_model_pkg::A_CTRL, value, 4'h1));
        want += 2;
        // Byte 0 not written: MODE keeps its legal value, no error.
        bus_plan.push_back(wr(qei_tb_model_pkg::A_CTRL, value, 4'h2));
      end
      for (int unsigned word = 0; word < NUM_WORDS; word++) bus_plan.push_back(rd(12'(word * 4)));
      drain(2);
      report.check_equal($sformatf("%s: error responses", test_name),
                         64'(model.hits.bus_errors - err0), 64'(want));
      // Requests during a reset and its release get no response.
      request_reset(3);
      for (int unsigned idx = 0; idx < 8; idx++) bus_plan.push_back(rd(qei_tb_model_pkg::A_ID));
      drain(4);
      for (int unsigned word = 0; word < NUM_WORDS; word++) bus_plan.push_back(rd(12'(word * 4)));
      drain(2);
    endtask

    // The pins while a reset is applied: irq_o, cmp_o and the response off
    // (Interfaces, Reset).
    function void expect_pins_in_reset(string when);
      report.check(vif.irq === 1'b0 && vif.cmp === 1'b0 && bvif.rsp.valid === 1'b0, $sformatf(
                   "%s: %s: irq_o %b, cmp_o %b, rsp.valid %b, all 0 due",
                   test_name,
                   when,
                   vif.irq,
                   vif.cmp,
                   bvif.rsp.valid
                   ));
    endfunction

    // rst_ni low for GLITCH_WIDTH from GLITCH_FALL after the edge just
    // passed, so no edge sees it low; the pins are checked just before the
    // fall, during the pulse and after it. The model takes the reset at
    // once: the next edge compares the design in reset.
    task automatic reset_glitch_pulse();
      fork
        begin
          #(GLITCH_FALL);
          report.check(vif.irq === 1'b1, $sformatf(
                       "%s: irq_o %b just before the reset pulse, 1 due", test_name, vif.irq));
          vif.rst_n = 1'b0;
          #1;
          expect_pins_in_reset("1 time unit into the reset pulse");
          #(GLITCH_WIDTH - 1);
          vif.rst_n = 1'b1;
          #1;
          expect_pins_in_reset("after the reset pulse, before the next edge");
        end
      join_none
      model.reset();
      rst_quiet_left = 3;
      resets++;
    endtask

    // A reset pulse shorter than a cycle between two edges, after 20 cycles
    // with no bus request, from a program with every output and many
    // registers away from their reset values: the block resets at once,
    // drops requests at the two release edges, answers from the third,
    // reads its reset values and counts normally again.
    task automatic test_reset_glitch();
      bit [31:0] extra;
      reg_rsp_t rsp;
      extra = '0;
      extra[qei_tb_model_pkg::C_CMP_EN] = 1'b1;
      extra[qei_tb_model_pkg::C_UT_EN] = 1'b1;
      bus_rate = 0;
      pos_poll = 1'b0;
      write_now(qei_tb_model_pkg::A_UT_PERIOD, 32'd5);
      write_now(qei_tb_model_pkg::A_IRQ_EN, 32'h3FF);
      write_now(qei_tb_model_pkg::A_CMP_PW, 32'hFFFF);
      write_now(qei_tb_model_pkg::A_CAP_CTRL, 32'h0000_0102);
      program_block(ctrl_of(qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_NEVER, extra),
                    32'h305, 32'd1000);
      write_now(qei_tb_model_pkg::A_CMP_SHADOW, 32'd602);
      write_now(qei_tb_model_pkg::A_POS, 32'd600);
      drain(4);
      // A full quadrature cycle: the pins are back at their idle levels.
      steps(1'b1, 4, span_now + 6);
      drain(span_now + 8);
      for (int unsigned word = 0; word < NUM_WORDS; word++) bus_plan.push_back(rd(12'(word * 4)));
      drain(2);
      expect_value("POS before the pulse", qei_tb_model_pkg::A_POS, '1, 32'd604);
      expect_value("CTRL before the pulse", qei_tb_model_pkg::A_CTRL, '1, ctrl_of(
                   qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_NEVER, extra));
      expect_value("STATUS.UTO before the pulse", qei_tb_model_pkg::A_STATUS, 32'h40, 32'h40);
      run(20);
      report.check(vif.cb.irq === 1'b1 && vif.cb.cmp === 1'b1, $sformatf(
                   "%s: irq_o %b, cmp_o %b before the reset pulse, both 1 due",
                   test_name,
                   vif.cb.irq,
                   vif.cb.cmp
                   ));
      reset_glitch_pulse();
      // A read of ID presented at each of the three edges after the pulse:
      // the block is in reset at the first two and drops them; the third
      // is the first to sample the bus.
      for (int unsigned idx = 0; idx < 3; idx++) bus_plan.push_back(rd(qei_tb_model_pkg::A_ID));
      for (int unsigned edge_idx = 1; edge_idx <= 4; edge_idx++) begin
        tick();
        rsp = bvif.cb.rsp;
        report.check(vif.cb.irq === 1'b0 && vif.cb.cmp === 1'b0, $sformatf(
                     "%s: edge %0d after the reset pulse: irq_o %b, cmp_o %b, 0 due",
                     test_name,
                     edge_idx,
                     vif.cb.irq,
                     vif.cb.cmp
                     ));
        if (edge_idx < 4) begin
          report.check(rsp.valid === 1'b0, $sformatf(
                       "%s: edge %0d after the reset pulse: a response to a request the block had to drop",
                       test_name,
                       edge_idx
                       ));
        end else begin
          report.check(
              rsp.valid === 1'b1 && rsp.error === 1'b0 && rsp.rdata === qei_tb_model_pkg::ID_VALUE,
              $sformatf(
              "%s: the read of ID at the third edge after the pulse answered valid %b error %b rdata 0x%08h, ID due",
              test_name,
              rsp.valid,
              rsp.error,
              rsp.rdata
              ));
        end
      end
      drain(2);
      for (int unsigned word = 0; word < NUM_WORDS; word++) bus_plan.push_back(rd(12'(word * 4)));
      drain(2);
      expect_value("CTRL after the pulse", qei_tb_model_pkg::A_CTRL, '1, 32'd0);
      expect_value("FILT after the pulse", qei_tb_model_pkg::A_FILT, '1, {
                   20'd0, 4'(TB_CFG.filt_depth_reset - 1), TB_CFG.filt_presc_reset});
      expect_value("STATUS after the pulse", qei_tb_model_pkg::A_STATUS, '1, 32'd0);
      expect_value("IRQ_EN after the pulse", qei_tb_model_pkg::A_IRQ_EN, '1, 32'd0);
      expect_value("POS after the pulse", qei_tb_model_pkg::A_POS, '1, 32'd0);
      expect_value("MAX after the pulse", qei_tb_model_pkg::A_MAX, '1, TB_CFG.max_reset);
      expect_value("CMP after the pulse", qei_tb_model_pkg::A_CMP, '1, 32'd0);
      expect_value("CMP_SHADOW after the pulse", qei_tb_model_pkg::A_CMP_SHADOW, '1, 32'd0);
      expect_value("CMP_PW after the pulse", qei_tb_model_pkg::A_CMP_PW, '1, 32'd0);
      expect_value("UT_PERIOD after the pulse", qei_tb_model_pkg::A_UT_PERIOD, '1,
                   TB_CFG.ut_period_reset);
      expect_value("UT_POS after the pulse", qei_tb_model_pkg::A_UT_POS, '1, 32'd0);
      expect_value("CAP_CTRL after the pulse", qei_tb_model_pkg::A_CAP_CTRL, '1, 32'd0);
      expect_value("CAP after the pulse", qei_tb_model_pkg::A_CAP, '1, 32'd0);
      // Normal operation again: ten counts up from 0.
      span_now = span_of(model.filt);
      gen.span = span_now;
      program_block(ctrl_of(qei_tb_model_pkg::MODE_X4, qei_tb_model_pkg::RMODE_NEVER), 32'h200,
                    32'd1000);
      pos_poll = 1'b1;
      steps(1'b1, 10, span_now + 6);
      drain(span_now + 8);
      pos_poll = 1'b0;
      expect_value("10 counts after the pulse", qei_tb_model_pkg::A_POS, '1, 32'd10);
    endtask

    // A reset between two directed tests of one run.
    task automatic between_tests();
      request_reset($urandom_range(1, 3));
      run(8);
      span_now = span_of(model.filt);
      gen.span = span_now;
    endtask

    task automatic run_directed(string name);
      bg_reads_only = 1'b1;
      case (name)
        "wrap": test_wrap();
        "idx_max": test_idx_max();
        "load_count": test_load_count();
        "cmp_wrap": test_cmp_wrap();
        "ut_one": test_ut_one();
        "cap_ovf": test_cap_ovf();
        "bad_bus": test_bad_bus();
        "reset_glitch": test_reset_glitch();
        default: report.error($sformatf("unknown +test=%s", name));
      endcase
    endtask

    task automatic start();
      // rst_ni low from time 0; the first edges apply it.
      drv.check_rule = 1'b0;
      bus_rate = 0;
      vif.rst_n = 1'b0;
      vif.cb.enc <= TB_CFG.pin_idle;
      @(bvif.cb);
      rst_low_left = 3;
      run(3);
      drv.check_rule = 1'b1;
      run(4);
      // Reset values against the model (every mapped register once).
      for (int unsigned word = 0; word < NUM_WORDS; word++) bus_plan.push_back(rd(12'(word * 4)));
      drain(2);
    endtask

    task automatic main();
      int unsigned seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      seed_used = seed;
      if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 100000;
      if (!$value$plusargs("test=%s", test_name)) test_name = "random";
      if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 1;
      if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
      void'($urandom(seed));
      fork
        drv.watchdog(longint'(num_cycles) * 4 + 400000);
      join_none
      start();
      case (test_name)
        "random": begin
          while (cyc < longint'(num_cycles)) begin
            if ($urandom_range(0, 2) != 0) target_phase($urandom_range(1500, 6000));
            else random_phase($urandom_range(1500, 8000));
          end
        end
        "targets": begin
          while (cyc < longint'(num_cycles)) target_phase($urandom_range(2000, 8000));
        end
        "all": begin
          run_directed("wrap");
          between_tests();
          run_directed("idx_max");
          between_tests();
          run_directed("load_count");
          between_tests();
          run_directed("cmp_wrap");
          between_tests();
          run_directed("ut_one");
          between_tests();
          run_directed("cap_ovf");
          between_tests();
          run_directed("bad_bus");
        end
        default: run_directed(test_name);
      endcase
      finish();
    endtask

    function void finish();
      string run_id;
      run_id = $sformatf("make test, %s +test=%s +seed=%0d", BENCH_NAME, test_name, seed_used);
      if (test_name == "random" || test_name == "targets") begin
        report.target($sformatf(
                      "qei legal transitions missed/extra: %0d/%0d of %0d (%s)",
                      legal_missed,
                      extra_total,
                      legal_total,
                      run_id
                      ));
        report.target($sformatf(
                      "qei glitches shorter than N x P counted: %0d of %0d (%s)",
                      glitch_counted,
                      glitch_total,
                      run_id
                      ));
      end
      // Directed runs one by one report through their checks; the run of
      // all of them reports its reads here with the random runs.
      if (test_name == "random" || test_name == "targets" || test_name == "all") begin
        report.target(
            $sformatf(
            "qei reads equal to the model: %0d of %0d (%s)", reads_equal, reads_compared, run_id));
        report.target($sformatf(
                      "qei position/capture/velocity reads equal to the model: %0d/%0d/%0d of %0d/%0d/%0d (%s)",
                      pos_equal,
                      capture_equal,
                      velocity_equal,
                      pos_reads,
                      capture_reads,
                      velocity_reads,
                      run_id
                      ));
      end
      report.finish($sformatf(
                    ", test %s, %0d cycles, %0d reads, %0d writes, %0d error responses, %0d resets in operation, %0d counts, %0d index events, %0d matches, %0d timeouts, %0d captures, %0d phase errors",
                    test_name,
                    cyc,
                    reads_compared,
                    writes_compared,
                    errors_compared,
                    resets,
                    model.hits.counts,
                    model.hits.idx_events,
                    model.hits.match_events,
                    model.hits.timeouts,
                    model.hits.captures,
                    model.hits.phase_errors
                    ),
                    reads_compared > 0 &&
                    ((test_name != "random" && test_name != "targets") || legal_total > 0));
    endfunction
  endclass

endpackage
