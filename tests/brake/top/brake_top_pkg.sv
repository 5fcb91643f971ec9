// Environment of the brake top-level bench: the per-cycle driver of the
// pins and the bus, the coil-and-switch model on the feedback pins, the
// scoreboard against the block model, the checks of every cycle (no
// release without both commands, fault to switches off), the ledgers of
// the targets, the constrained-random rounds and the directed corners.
package brake_top_pkg;

  import brake_tb_model_pkg::*;

  typedef cmn_pkg::reg_req_t reg_req_t;
  typedef cmn_pkg::reg_rsp_t reg_rsp_t;
  typedef brake_tb_coil_pkg::sw_fault_e sw_fault_e;

  localparam brake_pkg::brake_cfg_t TB_CFG = brake_pkg::BRAKE_CFG_DEFAULT;
  localparam int unsigned F_C = TB_CFG.cmd_filt;
  localparam int unsigned F_F = TB_CFG.fb_filt;
  localparam int unsigned REQUIRED_OFF_CLOCKS = 2;
  localparam int unsigned HIST = 16;
  // The reset pulse of test reset_glitch, in time units after a rising
  // edge: the clock is high for 5 and low for 5, so the pulse falls 1 into
  // the low phase and rises 2 later, before the next rising edge.
  localparam int unsigned GLITCH_FALL = 6;
  localparam int unsigned GLITCH_WIDTH = 2;

  // Edge classes of a switch output, for the timing ledgers.
  typedef enum int {
    EDGE_RELEASE,
    EDGE_PULLIN_END,
    EDGE_CHOP,
    EDGE_TPULSE,
    EDGE_ENGAGE,
    EDGE_FAULT,
    EDGE_OTHER,
    NUM_EDGE_KINDS
  } edge_kind_e;

  function automatic string edge_name(edge_kind_e kind);
    case (kind)
      EDGE_RELEASE: return "release";
      EDGE_PULLIN_END: return "pull-in end";
      EDGE_CHOP: return "hold chop";
      EDGE_TPULSE: return "test pulse";
      EDGE_ENGAGE: return "engage";
      EDGE_FAULT: return "fault";
      default: return "other";
    endcase
  endfunction

  // One timing register program of a round, drawn by the solver (once a
  // round: randomize() is slow in this simulator; per-cycle traffic uses
  // $urandom). Mostly values the random rounds can run through in a few
  // test periods; sometimes below the floor or above the ceiling (the
  // register clamps).
  class brake_prog;
    rand int unsigned disc;
    rand int unsigned settle;
    rand int unsigned pullin;
    rand int unsigned hold_step;
    rand int unsigned hold_duty;
    rand int unsigned tp_period;
    rand int unsigned tp_width;
    rand int unsigned hb;
    rand bit [9:0] irq_en;
    int unsigned coil_delay_max;

    constraint c_disc {
      disc dist {
        0 := 2,
        [1 : 8] :/ 4,
        [9 : 200] :/ 12,
        [201 : 5000] :/ 1
      };
    }
    constraint c_settle {
      settle dist {
        [  0 :   3] :/ 1,
        [  4 : 100] :/ 16,
        [101 : 300] :/ 1
      };
    }
    constraint c_pullin {
      pullin dist {
        [  0 :  127] :/ 1,
        [128 :  700] :/ 14,
        [701 : 3000] :/ 2
      };
    }
    constraint c_step {
      hold_step dist {
        [ 0 :  15] :/ 1,
        [16 :  40] :/ 14,
        [41 : 120] :/ 2
      };
    }
    constraint c_duty {
      hold_duty dist {
        [ 0 :  7] :/ 1,
        [ 8 : 24] :/ 14,
        [25 : 63] :/ 1
      };
    }
    constraint c_tp {
      tp_period dist {
        [0 : 1023] :/ 1,
        [1024 : 2500] :/ 14,
        [2501 : 4000] :/ 1
      };
      tp_width dist {
        [ 0 :   1] :/ 1,
        [ 2 :  64] :/ 14,
        [65 : 200] :/ 1
      };
    }
    constraint c_hb {
      hb dist {
        [  0 :   15] :/ 1,
        [ 16 :  300] :/ 4,
        [301 : 6000] :/ 12
      };
    }
  endclass

  // What a directed test expects of one response (-1: the model alone).
  typedef struct {
    int error;
    bit check_data;
    logic [31:0] rdata;
    logic [31:0] mask;
  } expect_t;

  localparam expect_t NO_EXPECT = '{error: -1, check_data: 1'b0, rdata: '0, mask: '0};

  class brake_env;
    virtual brake_tb_if vif;
    virtual cmn_bus_if bvif;
    cmn_tb_pkg::cmn_tb_report report;
    cmn_tb_pkg::cmn_bus_driver drv;
    block_model model;
    brake_tb_coil_pkg::brake_tb_coil coil;
    brake_prog prog;
    string test_name;
    longint unsigned cyc;

    // Stimulus: command levels and per-cycle plans, heartbeat, bus plan.
    bit cmd_lvl[2];
    bit cmd_plan[2][$];
    bit hb_lvl;
    bit hb_run;
    int unsigned hb_half;
    int unsigned hb_left;
    reg_req_t bus_plan[$];
    expect_t exp_plan[$];
    expect_t exp_due;
    reg_req_t exp_req_due;
    int unsigned bus_rate;
    bit fb_drive[2];
    // Reset in operation.
    int unsigned rst_low_left;
    int unsigned rst_quiet_left;
    int unsigned resets;

    // Pin history for the check of every cycle: consecutive engage samples
    // per command, and the level of the last run of F_C equal samples taken
    // while the block was running (qual_hist[ch][0] is the newest edge).
    int unsigned eng_run[2];
    int unsigned same_run[2];
    bit last_sample[2];
    bit qual[2];
    bit qual_hist[2][HIST];
    longint unsigned both_on_cycles;
    longint unsigned uncommanded_cycles;
    longint unsigned unqualified_cycles;
    longint unsigned checked_cycles;

    // Fault to both switches off.
    longint signed det_pending_cycle;
    bit det_pending_on;
    int worst_off_clocks;
    longint unsigned det_measured;
    longint unsigned det_with_switch_on;
    longint unsigned det_cycles_seen;
    longint unsigned cause_seen[NUM_CAUSES];

    // Edge ledgers: model edges and those the block made in the same cycle.
    bit model_sw_prev[2];
    bit dut_sw_prev[2];
    bit chop_seen[2];
    longint unsigned edges_total[NUM_EDGE_KINDS];
    longint unsigned edges_equal[NUM_EDGE_KINDS];
    // Fault_o rises by first cause (detection timing ledgers).
    longint unsigned rise_total[NUM_CAUSES];
    longint unsigned rise_equal[NUM_CAUSES];
    bit model_fault_prev;
    bit dut_fault_prev;

    // Targets on switch faults: armed stuck-on at a turn-on, later stuck-on,
    // stuck-off and open wire at a turn-on.
    longint signed son_on_cycle[2];
    longint unsigned son_period[2];
    int son_worst[2];
    longint unsigned son_cases;
    longint unsigned son_within;
    longint unsigned son_exact;
    longint signed late_cycle[2];
    longint unsigned late_period[2];
    int late_worst;
    longint unsigned late_cases;
    longint unsigned late_over_spec;
    longint signed soff_on_cycle[2];
    longint unsigned soff_settle[2];
    int soff_worst;
    longint unsigned soff_cases;
    longint unsigned soff_exact;
    bit soff_armed[2];
    longint unsigned tp_dropouts;
    bit coil_lifted_prev;

    // Coverage of the run.
    longint unsigned cov_releases;
    longint unsigned cov_holds;
    longint unsigned cov_tpulses;
    longint unsigned cov_clears;
    longint unsigned cov_refused_clears;
    longint unsigned cov_bad_key;
    longint unsigned cov_locked_writes;
    longint unsigned cov_unmapped;
    longint unsigned cov_ro_writes;
    longint unsigned cov_lock;
    longint unsigned cov_glitches;
    longint unsigned directed_checks;
    longint unsigned directed_failures;
    longint unsigned rsp_checked;
    longint unsigned mismatch_cycles;
    longint unsigned trace_from;
    longint unsigned trace_to;
    // 0: no reset in operation and no lock in the random rounds (the upset
    // campaign's workloads replay one stretch of running).
    bit allow_resets;

    function new(virtual brake_tb_if vif_in, virtual cmn_bus_if bvif_in, string name);
      vif = vif_in;
      bvif = bvif_in;
      test_name = name;
      report = new("brake_top");
      drv = new(bvif_in, report);
      model = new(cfg_of(TB_CFG));
      coil = new(1, 1, 1'b1);
      prog = new();
      cyc = 0;
      cmd_lvl = '{1'b0, 1'b0};
      hb_lvl = 1'b0;
      hb_run = 1'b1;
      hb_half = 100;
      hb_left = 100;
      exp_due = NO_EXPECT;
      bus_rate = 0;
      fb_drive = '{1'b0, 1'b0};
      rst_low_left = 0;
      rst_quiet_left = 0;
      resets = 0;
      for (int ch = 0; ch < 2; ch++) begin
        eng_run[ch] = 0;
        same_run[ch] = 0;
        last_sample[ch] = 1'b0;
        qual[ch] = 1'b0;
        foreach (qual_hist[ch][i]) qual_hist[ch][i] = 1'b0;
        model_sw_prev[ch] = 1'b0;
        dut_sw_prev[ch] = 1'b0;
        chop_seen[ch] = 1'b0;
        son_on_cycle[ch] = -1;
        son_worst[ch] = 0;
        late_cycle[ch] = -1;
        soff_on_cycle[ch] = -1;
        soff_armed[ch] = 1'b0;
      end
      both_on_cycles = 0;
      uncommanded_cycles = 0;
      unqualified_cycles = 0;
      checked_cycles = 0;
      det_pending_cycle = -1;
      worst_off_clocks = -1;
      det_measured = 0;
      det_with_switch_on = 0;
      det_cycles_seen = 0;
      foreach (cause_seen[i]) cause_seen[i] = 0;
      foreach (edges_total[i]) begin
        edges_total[i] = 0;
        edges_equal[i] = 0;
      end
      foreach (rise_total[i]) begin
        rise_total[i] = 0;
        rise_equal[i] = 0;
      end
      model_fault_prev = 1'b1;
      dut_fault_prev = 1'b1;
      son_cases = 0;
      son_within = 0;
      son_exact = 0;
      late_worst = 0;
      late_cases = 0;
      late_over_spec = 0;
      soff_worst = 0;
      soff_cases = 0;
      soff_exact = 0;
      tp_dropouts = 0;
      coil_lifted_prev = 1'b0;
      cov_releases = 0;
      cov_holds = 0;
      cov_tpulses = 0;
      cov_clears = 0;
      cov_refused_clears = 0;
      cov_bad_key = 0;
      cov_locked_writes = 0;
      cov_unmapped = 0;
      cov_ro_writes = 0;
      cov_lock = 0;
      cov_glitches = 0;
      directed_checks = 0;
      directed_failures = 0;
      rsp_checked = 0;
      mismatch_cycles = 0;
      trace_from = 0;
      trace_to = 0;
      allow_resets = 1'b1;
      void'($value$plusargs("trace_from=%d", trace_from));
      void'($value$plusargs("trace_to=%d", trace_to));
    endfunction

    static function reg_req_t rd(logic [11:0] addr);
      return cmn_tb_pkg::cmn_bus_driver::make_req(1'b0, addr);
    endfunction

    static function reg_req_t wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      return cmn_tb_pkg::cmn_bus_driver::make_req(1'b1, addr, data, strb);
    endfunction

    // ------------------------------------------------------------------
    // One cycle: pins and request for the coming edge, the edge, the
    // checks of the cycle that ended there, then the models' edge.
    // ------------------------------------------------------------------
    task automatic tick();
      reg_req_t req;
      reg_rsp_t rsp;
      bit rst_now;
      bit sw_now[2];
      bit flt_now;
      bit irq_now;
      bit fb_new[2];
      bit running_at_edge;
      bit sw_before[2];
      bit armed_before[2];
      expect_t exp_now;
      for (int ch = 0; ch < 2; ch++) begin
        if (cmd_plan[ch].size() > 0) cmd_lvl[ch] = cmd_plan[ch].pop_front();
      end
      if (hb_run) begin
        if (hb_left <= 1) begin
          hb_lvl  = !hb_lvl;
          hb_left = hb_half;
        end else begin
          hb_left--;
        end
      end
      vif.cb.cmd_a <= cmd_lvl[0];
      vif.cb.cmd_b <= cmd_lvl[1];
      vif.cb.hb <= hb_lvl;
      vif.cb.fb_a <= fb_drive[0];
      vif.cb.fb_b <= fb_drive[1];
      exp_now = NO_EXPECT;
      if (bus_plan.size() > 0) begin
        req = bus_plan.pop_front();
        exp_now = exp_plan.pop_front();
      end else if (bus_rate > 0 && $urandom_range(99, 0) < bus_rate) begin
        req = random_req();
      end else begin
        req = '0;
      end
      drv.check_rule = (rst_low_left == 0 && rst_quiet_left == 0);
      drv.drive_cycle(req, rsp);
      cyc++;
      rst_now   = vif.cb.rst_n;
      sw_now[0] = vif.cb.sw_a;
      sw_now[1] = vif.cb.sw_b;
      flt_now   = vif.cb.fault;
      irq_now   = vif.cb.irq;
      if (rst_now !== 1'b1) model.reset();
      // Before the first edge the outputs are the random initial state: a
      // simulator applies an asynchronous reset on its edge, and when the
      // random state already holds the internal reset low there is none
      // until the first clock edge (silicon holds the flops at the level).
      if (cyc == 1) begin
        model.edge_step(1'b0, '0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
        fb_drive = '{1'b0, 1'b0};
        model_sw_prev = '{1'b0, 1'b0};
        dut_sw_prev = '{1'b0, 1'b0};
        schedule_reset();
        return;
      end
      compare(rsp, sw_now, flt_now, irq_now);
      if (exp_due.error >= 0) begin
        directed_checks++;
        if (rsp.valid !== 1'b1 || rsp.error !== 1'(exp_due.error) || (exp_due.check_data &&
            ((rsp.rdata & exp_due.mask) !== (exp_due.rdata & exp_due.mask)))) begin
          directed_failures++;
          report.error($sformatf(
                       "cycle %0d (%s): the %s of 0x%03h answered valid %b error %b rdata 0x%08h; the specification asks for error %0d%s",
                       cyc,
                       test_name,
                       exp_req_due.write ? "write" : "read",
                       exp_req_due.addr,
                       rsp.valid,
                       rsp.error,
                       rsp.rdata,
                       exp_due.error,
                       exp_due.check_data ? $sformatf(
                           " rdata 0x%08h under mask 0x%08h", exp_due.rdata, exp_due.mask
                       ) : ""
                       ));
        end else begin
          report.checks++;
        end
      end
      exp_due = req.valid ? exp_now : NO_EXPECT;
      exp_req_due = req;
      check_pins(sw_now);
      sw_before = dut_sw_prev;
      ledgers(sw_now, flt_now);
      if (cyc >= trace_from && cyc <= trace_to) trace(req, rsp, sw_now, flt_now);
      armed_before[0] = coil.sw_a.armed_valid;
      armed_before[1] = coil.sw_b.armed_valid;
      coil.step(sw_now[0], sw_now[1], fb_new[0], fb_new[1]);
      // A fault armed for the turn-on took effect in this cycle.
      if (armed_before[0] && !coil.sw_a.armed_valid) begin
        son_on_cycle[0] = longint'(cyc);
        son_period[0]   = model.copy[0][T_TP_PERIOD];
      end
      if (armed_before[1] && !coil.sw_b.armed_valid) begin
        son_on_cycle[1] = longint'(cyc);
        son_period[1]   = model.copy[1][T_TP_PERIOD];
      end
      for (int ch = 0; ch < 2; ch++) begin
        if (soff_armed[ch] && sw_now[ch] === 1'b1 && sw_before[ch] === 1'b0) begin
          soff_on_cycle[ch] = longint'(cyc);
          soff_settle[ch] = model.copy[ch][T_SETTLE];
          soff_armed[ch] = 1'b0;
        end
      end
      running_at_edge = model.running() && rst_now === 1'b1;
      history(running_at_edge, rst_now === 1'b1);
      classify_bus(req);
      model.edge_step(rst_now === 1'b1, req, cmd_lvl[0], cmd_lvl[1], hb_lvl, fb_drive[0],
                      fb_drive[1]);
      fb_drive = fb_new;
      model_after_edge();
      schedule_reset();
    endtask

    task automatic run(int unsigned cycles);
      for (int unsigned idx = 0; idx < cycles; idx++) tick();
    endtask

    // Runs until the bus plan and the command plans are empty.
    task automatic drain(int unsigned extra = 0);
      while (bus_plan.size() > 0 || cmd_plan[0].size() > 0 || cmd_plan[1].size() > 0) tick();
      run(extra);
    endtask

    function void trace(reg_req_t req, reg_rsp_t rsp, bit sw_now[2], bit flt_now);
      $display(
          "TRACE %0d rst=%b cmd=%b%b hb=%b fb=%b%b req=%b%b %03h %08h | dut sw=%b%b flt=%b rsp=%b%b%08h | model sw=%b%b flt=%b st=%0d/%0d views=%b%b/%b%b tc=%0d/%0d det=%03h",
          cyc, vif.rst_n, cmd_lvl[0], cmd_lvl[1], hb_lvl, fb_drive[0], fb_drive[1], req.valid,
          req.write, req.addr, req.wdata, sw_now[0], sw_now[1], flt_now, rsp.valid, rsp.error,
          rsp.rdata, model.sw(0), model.sw(1), model.fault_o(), model.seqs[0].state,
          model.seqs[1].state, model.views[0].cmd(0), model.views[0].cmd(1), model.views[1].cmd(0),
          model.views[1].cmd(1), model.tps[0].tcnt, model.tps[1].tcnt, model.detections());
    endfunction

    // ------------------------------------------------------------------
    // Scoreboard: every output in every cycle
    // ------------------------------------------------------------------
    function void compare(reg_rsp_t rsp, bit sw_now[2], bit flt_now, bit irq_now);
      string what;
      bit bad;
      what = $sformatf("cycle %0d (%s)", cyc, test_name);
      bad = sw_now[0] !== model.sw(0) || sw_now[1] !== model.sw(1) || flt_now !== model.fault_o() ||
          irq_now !== model.irq || rsp.valid !== model.rsp_valid;
      report.check_equal({what, " sw_a_o"}, 64'(vif.cb.sw_a), 64'(model.sw(0)));
      report.check_equal({what, " sw_b_o"}, 64'(vif.cb.sw_b), 64'(model.sw(1)));
      report.check_equal({what, " fault_o"}, 64'(vif.cb.fault), 64'(model.fault_o()));
      report.check_equal({what, " irq_o"}, 64'(vif.cb.irq), 64'(model.irq));
      report.check_equal({what, " rsp.valid"}, 64'(rsp.valid), 64'(model.rsp_valid));
      if (model.rsp_valid) begin
        report.check_equal({what, " rsp.error"}, 64'(rsp.error), 64'(model.rsp_error));
        report.check_equal({what, " rsp.rdata"}, 64'(rsp.rdata), 64'(model.rsp_rdata));
        bad |= rsp.error !== model.rsp_error || rsp.rdata !== model.rsp_rdata;
        rsp_checked++;
      end
      if (bad) mismatch_cycles++;
    endfunction

    // ------------------------------------------------------------------
    // No release without both commands, from the pins alone: the
    // specification's rule (a command sampled at engage at each of the
    // last F_C + 3 edges forbids both switches on), and the stronger one
    // the filter gives: both on in t needs, for each command, a last run
    // of F_C equal samples at release among the edges up to t - 4.
    // ------------------------------------------------------------------
    function void check_pins(bit sw_now[2]);
      checked_cycles++;
      if (sw_now[0] === 1'b1 && sw_now[1] === 1'b1) begin
        both_on_cycles++;
        if (eng_run[0] >= F_C + 3 || eng_run[1] >= F_C + 3) begin
          uncommanded_cycles++;
          report.error($sformatf(
                       "cycle %0d (%s): both switches on while a command was at engage for the last %0d edges (A %0d, B %0d)",
                       cyc,
                       test_name,
                       F_C + 3,
                       eng_run[0],
                       eng_run[1]
                       ));
        end
        if (!qual_hist[0][3] || !qual_hist[1][3]) begin
          unqualified_cycles++;
          report.error($sformatf(
                       "cycle %0d (%s): both switches on though a command's last %0d-sample run at the edge 4 cycles back was not release (A %b, B %b)",
                       cyc,
                       test_name,
                       F_C,
                       qual_hist[0][3],
                       qual_hist[1][3]
                       ));
        end
      end
      if (sw_now[0] === 1'b1 || sw_now[1] === 1'b1) report.checks++;
    endfunction

    // The samples of this edge enter the history.
    function void history(bit running_at_edge, bit rst_high);
      for (int ch = 0; ch < 2; ch++) begin
        eng_run[ch] = cmd_lvl[ch] ? 0 : eng_run[ch] + 1;
        if (!running_at_edge) begin
          // The block's synchronizers and filters are held at engage.
          same_run[ch] = 0;
          qual[ch] = 1'b0;
          last_sample[ch] = 1'b0;
        end else begin
          same_run[ch] = (cmd_lvl[ch] == last_sample[ch] && same_run[ch] > 0) ? same_run[ch] + 1 : 1;
          last_sample[ch] = cmd_lvl[ch];
          if (same_run[ch] >= F_C) qual[ch] = cmd_lvl[ch];
        end
        for (int i = HIST - 1; i > 0; i--) qual_hist[ch][i] = qual_hist[ch][i-1];
        qual_hist[ch][0] = qual[ch];
      end
    endfunction

    // ------------------------------------------------------------------
    // Ledgers of the cycle that ended: fault to switches off, the timing
    // of every switch edge and fault_o rise against the model, switch
    // faults, coil drop-outs in a test pulse
    // ------------------------------------------------------------------
    function void ledgers(bit sw_now[2], bit flt_now);
      // Fault to both switches off, from the detection cycle d.
      if (det_pending_cycle >= 0) begin
        int clocks;
        clocks = int'(longint'(cyc) - det_pending_cycle);
        if (sw_now[0] === 1'b0 && sw_now[1] === 1'b0) begin
          if (clocks > worst_off_clocks) worst_off_clocks = clocks;
          det_measured++;
          det_pending_cycle = -1;
        end else if (clocks > 8) begin
          report.error($sformatf(
                       "cycle %0d (%s): switches still on %0d cycles after the detection in cycle %0d",
                       cyc,
                       test_name,
                       clocks,
                       det_pending_cycle
                       ));
          det_pending_cycle = -1;
        end
      end
      // Edges of the switch outputs: the model's edge and the block's in
      // the same cycle.
      for (int ch = 0; ch < 2; ch++) begin
        if (model.sw(ch) != model_sw_prev[ch]) begin
          edge_kind_e kind;
          kind = classify_edge(ch, model.sw(ch));
          edges_total[kind]++;
          if (sw_now[ch] === model.sw(ch) && dut_sw_prev[ch] === model_sw_prev[ch])
            edges_equal[kind]++;
        end
        model_sw_prev[ch] = model.sw(ch);
        dut_sw_prev[ch]   = sw_now[ch];
      end
      // fault_o rises, by the lowest cause bit of the detection.
      if (model.fault_o() && !model_fault_prev && model.running()) begin
        int unsigned first_cause;
        first_cause = 0;
        for (int i = NUM_CAUSES - 1; i >= 1; i--) if (model.flt.cause[i]) first_cause = i;
        rise_total[first_cause]++;
        if (flt_now === 1'b1 && dut_fault_prev === 1'b0) rise_equal[first_cause]++;
      end
      model_fault_prev = model.fault_o();
      dut_fault_prev   = flt_now;
      // Coil released and a test pulse under way: a drop-out here is the
      // pulse's (pull-in or the on-interval of the chop).
      if (coil_lifted_prev && !coil.lifted && model.running() && (model.last_tp[0] ||
                                                                   model.last_tp[1])
          && model.last_go[0] && model.last_go[1] && (model.seqs[1].state == ST_PULLIN ||
          longint'(model.seqs[1].phase) < model.copy[1][T_DUTY])) begin
        tp_dropouts++;
        report.error($sformatf(
                     "cycle %0d (%s): the coil dropped out during a test pulse", cyc, test_name));
      end
      coil_lifted_prev = coil.lifted;
    endfunction

    // What made the model's switch change in this cycle (from the values
    // of the cycle before, which the model kept from its last edge).
    function edge_kind_e classify_edge(int ch, bit rose);
      if (!rose) begin
        if (!model.last_rel[ch]) return EDGE_ENGAGE;
        if (model.last_kill[ch]) return EDGE_FAULT;
        if (model.last_tp[ch]) return EDGE_TPULSE;
        if (model.last_state[ch] == ST_HOLD) begin
          if (!chop_seen[ch]) begin
            chop_seen[ch] = 1'b1;
            return EDGE_PULLIN_END;
          end
          return EDGE_CHOP;
        end
        return EDGE_OTHER;
      end
      if (model.last_state[ch] == ST_PULLIN && model.last_pcnt[ch] == 0) begin
        chop_seen[ch] = 1'b0;
        return EDGE_RELEASE;
      end
      if (model.prev_tp[ch]) return EDGE_TPULSE;
      if (model.last_state[ch] == ST_HOLD) return EDGE_CHOP;
      return EDGE_OTHER;
    endfunction

    // After the model's edge: detections of the cycle that ended there.
    function void model_after_edge();
      bit armed_turn_on[2];
      if (!model.last_active) return;
      if (model.last_det_any) begin
        det_cycles_seen++;
        for (int i = 0; i < NUM_CAUSES; i++) if (model.last_det[i]) cause_seen[i]++;
        if (det_pending_cycle < 0) begin
          det_pending_cycle = longint'(cyc);
          if (model_sw_prev[0] || model_sw_prev[1]) det_with_switch_on++;
        end
      end
      for (int ch = 0; ch < 2; ch++) begin
        if (model.last_go[ch] && model.last_state[ch] == ST_OFF) cov_releases++;
        if (model.last_state[ch] == ST_PULLIN && model.seqs[ch].state == ST_HOLD) cov_holds++;
        if (model.last_tp[ch] && !model.prev_tp[ch]) cov_tpulses++;
      end
      if (model.last_clear) cov_clears++;
      switch_fault_ledgers();
    endfunction

    // Switch faults: the turn-on cycle (first cycle the output is 1) and
    // the detection of the channel's readback or test pulse.
    function void switch_fault_ledgers();
      for (int ch = 0; ch < 2; ch++) begin
        bit det_ch;
        det_ch = model.last_det[ch==0?C_RB_A : C_RB_B] || model.last_det[ch==0?C_TP_A : C_TP_B];
        // The output of the cycle after this edge is model.sw(ch).
        if (son_on_cycle[ch] >= 0 && det_ch) begin
          int clocks;
          clocks = int'(longint'(cyc) - son_on_cycle[ch]);
          son_cases++;
          if (clocks > son_worst[ch]) son_worst[ch] = clocks;
          if (longint'(clocks) <= longint'(son_period[ch])) son_within++;
          if (longint'(clocks) == (ch == 0 ? longint'(son_period[ch] >> 1) - 2 :
                                   longint'(son_period[ch]) - 2))
            son_exact++;
          son_on_cycle[ch] = -1;
        end
        if (late_cycle[ch] >= 0 && det_ch) begin
          int clocks;
          longint unsigned period;
          clocks = int'(longint'(cyc) - late_cycle[ch]);
          period = late_period[ch];
          late_cases++;
          if (clocks > late_worst) late_worst = clocks;
          // The specification's bound: T + (check - start) cycles after the
          // stick (the end of the next check window).
          if (longint'(clocks) > longint'(period) + tpulse_model::check_of(
                  ch == 1, period
              ) - longint'(tpulse_model::start_of(
                  ch == 1, period
              ))) begin
            late_over_spec++;
            report.error($sformatf(
                         "cycle %0d (%s): switch %s stuck on in a release found %0d cycles later, beyond T + (check - start)",
                         cyc,
                         test_name,
                         ch == 0 ? "A" : "B",
                         clocks
                         ));
          end
          late_cycle[ch] = -1;
        end
        if (soff_on_cycle[ch] >= 0 && det_ch) begin
          int clocks;
          clocks = int'(longint'(cyc) - soff_on_cycle[ch]);
          soff_cases++;
          if (clocks > soff_worst) soff_worst = clocks;
          if (longint'(clocks) == longint'(soff_settle[ch])) soff_exact++;
          else
            report.error($sformatf(
                         "cycle %0d (%s): stuck-off or open wire of switch %s found %0d cycles after its turn-on, SETTLE_TIME %0d",
                         cyc,
                         test_name,
                         ch == 0 ? "A" : "B",
                         clocks,
                         soff_settle[ch]
                         ));
          soff_on_cycle[ch] = -1;
        end
        // A measurement ends without a figure when the release ends or
        // another detection comes first.
        if (!model.last_go[ch] || (model.last_det_any && !det_ch)) begin
          son_on_cycle[ch]  = -1;
          late_cycle[ch]    = -1;
          soff_on_cycle[ch] = -1;
        end
      end
    endfunction

    // Coil faults armed for a turn-on start their measurement in the
    // turn-on cycle (the tick sees the model's turn-on one edge ahead).
    function void arm_stuck_on(int ch);
      if (ch == 0) begin
        coil.sw_a.armed = brake_tb_coil_pkg::SW_STUCK_ON;
        coil.sw_a.armed_valid = 1'b1;
      end else begin
        coil.sw_b.armed = brake_tb_coil_pkg::SW_STUCK_ON;
        coil.sw_b.armed_valid = 1'b1;
      end
    endfunction

    function void set_coil_fault(int ch, sw_fault_e fault);
      if (ch == 0) coil.sw_a.fault = fault;
      else coil.sw_b.fault = fault;
    endfunction

    function void repair_coil();
      coil.sw_a.fault = brake_tb_coil_pkg::SW_OK;
      coil.sw_b.fault = brake_tb_coil_pkg::SW_OK;
      coil.sw_a.armed_valid = 1'b0;
      coil.sw_b.armed_valid = 1'b0;
    endfunction

    // ------------------------------------------------------------------
    // Bus requests
    // ------------------------------------------------------------------
    function void classify_bus(reg_req_t req);
      logic [11:0] word;
      if (!req.valid || !model.running()) return;
      word = {req.addr[11:2], 2'b00};
      if (!model.mapped(word)) cov_unmapped++;
      else if (req.write && (word == A_ID || word == A_CAUSE || word == A_STATE)) cov_ro_writes++;
      else if (req.write && model.lock && (word == A_CTRL || timing_index(word) >= 0))
        cov_locked_writes++;
      else if (req.write && word == A_CLEAR) begin
        if (req.wdata != KEY || req.wstrb != 4'hF) cov_bad_key++;
        else if (!(model.views[0].engage_now() && model.views[1].engage_now()))
          cov_refused_clears++;
      end
      if (req.write && word == A_CTRL && req.wdata[0] && req.wstrb[0] && !model.lock) cov_lock++;
    endfunction

    function logic [3:0] pick_strobe();
      case ($urandom_range(
          5, 0
      ))
        0: return 4'(($urandom_range(15, 0)));
        default: return 4'hF;
      endcase
    endfunction

    // Background traffic: reads of every register, writes of STATUS and
    // IRQ_EN, bad accesses, wrong keys; timing writes only in programs.
    function reg_req_t random_req();
      int unsigned pick;
      logic [11:0] addr;
      pick = $urandom_range(99, 0);
      if (pick < 55) begin
        addr = 12'(4 * $urandom_range(15, 0));
        return rd(addr | 12'($urandom_range(3, 0)));
      end
      if (pick < 65) return wr(A_STATUS, $urandom, pick_strobe());
      if (pick < 72) return wr(A_IRQ_EN, $urandom, pick_strobe());
      if (pick < 78) return $urandom_range(1, 0) ? rd(bad_address()) : wr(bad_address(), $urandom);
      if (pick < 84)
        return wr(
            $urandom_range(
                2, 0
            ) == 0 ? A_ID : ($urandom_range(
                1, 0
            ) ? A_CAUSE : A_STATE),
            $urandom,
            pick_strobe()
        );
      if (pick < 92)
        return wr(
            A_CLEAR,
            $urandom_range(
                3, 0
            ) == 0 ? KEY : $urandom,
            $urandom_range(
                1, 0) ? 4'hF : pick_strobe()
        );
      if (pick < 96) return wr(A_CTRL, 32'h0, 4'hF);
      return rd(A_CLEAR);
    endfunction

    static function logic [11:0] bad_address();
      case ($urandom_range(
          3, 0
      ))
        0: return 12'h01C;
        1: return 12'hFFC;
        2: return 12'h040;
        default: return 12'(4 * $urandom_range(1023, 16));
      endcase
    endfunction

    // A request into the plan, with the error the specification asks for
    // (-1: the model alone judges it).
    function void plan_req(reg_req_t req, int expect_error = -1);
      expect_t e;
      e = NO_EXPECT;
      e.error = expect_error;
      bus_plan.push_back(req);
      exp_plan.push_back(e);
    endfunction

    // A read whose data the directed test knows from the specification.
    function void plan_read(logic [11:0] addr, logic [31:0] rdata, logic [31:0] mask = '1);
      expect_t e;
      e = '{error: 0, check_data: 1'b1, rdata: rdata, mask: mask};
      bus_plan.push_back(rd(addr));
      exp_plan.push_back(e);
    endfunction

    function void plan_idle(int unsigned cycles);
      for (int unsigned i = 0; i < cycles; i++) plan_req('0);
    endfunction

    // The timing program of a round (each clamped by the block).
    function void plan_program(brake_prog p);
      plan_req(wr(A_DISC, p.disc));
      plan_req(wr(A_SETTLE, p.settle));
      plan_req(wr(A_PULLIN, p.pullin));
      plan_req(wr(A_STEP, p.hold_step));
      plan_req(wr(A_DUTY, p.hold_duty));
      plan_req(wr(A_TP_PERIOD, p.tp_period));
      plan_req(wr(A_TP_WIDTH, p.tp_width));
      plan_req(wr(A_HB, p.hb));
      plan_req(wr(A_IRQ_EN, 32'(p.irq_en)));
    endfunction

    // ------------------------------------------------------------------
    // Commands, heartbeat, reset
    // ------------------------------------------------------------------
    // Both commands to a level, the second skew cycles after the first.
    function void plan_commands(bit level, int unsigned skew, bit a_first);
      int first;
      int second;
      first  = a_first ? 0 : 1;
      second = 1 - first;
      for (int ch = 0; ch < 2; ch++) cmd_plan[ch].delete();
      cmd_plan[first].push_back(level);
      for (int unsigned i = 0; i < skew; i++) begin
        cmd_plan[second].push_back(cmd_lvl[second]);
        if (i + 1 < skew) cmd_plan[first].push_back(level);
      end
      cmd_plan[second].push_back(level);
    endfunction

    // A pulse of len cycles on one command.
    function void plan_glitch(int ch, int unsigned len);
      cmd_plan[ch].delete();
      for (int unsigned i = 0; i < len; i++) cmd_plan[ch].push_back(!cmd_lvl[ch]);
      cmd_plan[ch].push_back(cmd_lvl[ch]);
      cov_glitches++;
    endfunction

    // Heartbeat: a toggle every half cycles, safely inside HB_TIMEOUT.
    function void heartbeat_safe();
      longint unsigned limit;
      limit   = model.hb_timeout;
      hb_run  = 1'b1;
      hb_half = (limit > 8) ? $urandom_range(int'((limit > 2000 ? 2000 : limit) / 2), 1) : 1;
      if (hb_left > hb_half) hb_left = hb_half;
    endfunction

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
          rst_quiet_left = 4;
        end
      end else if (rst_quiet_left > 0) begin
        rst_quiet_left--;
        if (rst_quiet_left == 0) drv.reset_seen();
      end
    endfunction

    task automatic reset_in_operation(int unsigned low_cycles);
      request_reset(low_cycles);
      run(low_cycles + 6);
    endtask

    // ------------------------------------------------------------------
    // Directed helpers: the specification's figures, independent of the
    // model (which is compared in every cycle as well)
    // ------------------------------------------------------------------
    function void expect_true(bit ok, string what);
      directed_checks++;
      if (!ok) directed_failures++;
      report.check(ok, $sformatf("cycle %0d (%s): %s", cyc, test_name, what));
    endfunction

    // Runs until the block's pin matches or max cycles; returns the cycle
    // (the tick count) of the first cycle with the value, -1 if none.
    task automatic wait_pin(string pin, bit value, int unsigned max, output longint signed at);
      at = -1;
      for (int unsigned i = 0; i < max; i++) begin
        tick();
        if (pin_now(pin) === value) begin
          at = longint'(cyc);
          return;
        end
      end
    endtask

    function logic pin_now(string pin);
      case (pin)
        "sw_a":  return vif.cb.sw_a;
        "sw_b":  return vif.cb.sw_b;
        "fault": return vif.cb.fault;
        "irq":   return vif.cb.irq;
        default: return 1'bx;
      endcase
    endfunction

    // Engaged, fault cleared, heartbeat running, a known timing program.
    task automatic start_clean(int unsigned disc = 64, int unsigned settle = 32,
                               int unsigned pullin = 256, int unsigned hold_step = 16,
                               int unsigned hold_duty = 16, int unsigned tp_period = 2048,
                               int unsigned tp_width = 8, int unsigned hb = 4096);
      cmd_plan[0].delete();
      cmd_plan[1].delete();
      cmd_lvl = '{1'b0, 1'b0};
      repair_coil();
      hb_run  = 1'b1;
      hb_half = 50;
      hb_left = 50;
      plan_req(wr(A_DISC, disc));
      plan_req(wr(A_SETTLE, settle));
      plan_req(wr(A_PULLIN, pullin));
      plan_req(wr(A_STEP, hold_step));
      plan_req(wr(A_DUTY, hold_duty));
      plan_req(wr(A_TP_PERIOD, tp_period));
      plan_req(wr(A_TP_WIDTH, tp_width));
      plan_req(wr(A_HB, hb));
      drain(F_C + 8);
      plan_req(wr(A_CLEAR, KEY), 0);
      plan_req(wr(A_STATUS, 32'hFFFF_FFFF));
      drain(4);
      expect_true(vif.cb.fault === 1'b0, "fault_o still 1 after an accepted clear");
    endtask

    // Release both commands in one cycle; returns the cycle whose edge
    // samples them first (the specification's c) and the turn-on cycle.
    task automatic release_both(output longint signed c_sample, output longint signed t_on);
      plan_commands(1'b1, 0, 1'b1);
      tick();
      c_sample = longint'(cyc);
      wait_pin("sw_a", 1'b1, F_C + 20, t_on);
    endtask

    // ------------------------------------------------------------------
    // Report
    // ------------------------------------------------------------------
    function void print_figures(bit random_runs);
      string edges;
      string rises;
      if (!random_runs) begin
        $display(
            "directed run: no release without both commands: %0d and %0d violating cycles in %0d; directed checks %0d, failed %0d",
            uncommanded_cycles, unqualified_cycles, checked_cycles, directed_checks,
            directed_failures);
      end
      edges = "";
      for (int k = 0; k < NUM_EDGE_KINDS; k++) begin
        if (k == EDGE_OTHER && edges_total[k] == 0) continue;
        edges = {
          edges,
          $sformatf(
              "%s%s %0d/%0d", sep(edges), edge_name(edge_kind_e'(k)), edges_equal[k], edges_total[k]
          )
        };
      end
      rises = "";
      for (int i = 1; i < NUM_CAUSES; i++) begin
        if (rise_total[i] == 0) continue;
        rises = {
          rises, $sformatf("%s%s %0d/%0d", sep(rises), cause_name(i), rise_equal[i], rise_total[i])
        };
      end
      $display("causes detected (cycles): %s", cause_list());
      $display(
          "coverage: releases %0d, holds %0d, test pulses %0d, clears %0d, refused clears %0d, bad keys %0d, locked writes %0d, unmapped %0d, read-only writes %0d, locks %0d, glitches %0d, resets %0d, responses checked %0d",
          cov_releases, cov_holds, cov_tpulses, cov_clears, cov_refused_clears, cov_bad_key,
          cov_locked_writes, cov_unmapped, cov_ro_writes, cov_lock, cov_glitches, resets,
          rsp_checked);
      if (random_runs)
        report.target($sformatf(
                      "brake no release without both commands: %0d cycles with both switches on while a command was at engage for F_c+3 edges, %0d without a qualified release, in %0d cycles (%0d with both on) (required 0) (make test, bench brake_top)",
                      uncommanded_cycles,
                      unqualified_cycles,
                      checked_cycles,
                      both_on_cycles
                      ));
      if (random_runs)
        report.target($sformatf(
                      "brake fault to both switches off: worst %0d clocks over %0d detections, %0d with a switch on (required <= %0d) (make test, bench brake_top)",
                      worst_off_clocks,
                      det_measured,
                      det_with_switch_on,
                      REQUIRED_OFF_CLOCKS
                      ));
      if (random_runs)
        report.target($sformatf(
                      "brake switch edges at the model's cycle: %s (exact to one clock) (make test, bench brake_top)",
                      edges
                      ));
      if (random_runs)
        report.target($sformatf(
                      "brake fault_o rises at the model's cycle, by first cause: %s (discrepancy, settle, heartbeat times exact) (make test, bench brake_top)",
                      rises
                      ));
      if (son_cases > 0 && random_runs)
        report.target($sformatf(
                      "brake stuck-on switch (stuck at its turn-on) detected within one test period: %0d of %0d, %0d of them by the test pulse's check in r+H (A) or r+T (B); worst A %0d, B %0d clocks after the turn-on (make test, bench brake_top)",
                      son_within,
                      son_cases,
                      son_exact,
                      son_worst[0],
                      son_worst[1]
                      ));
      if (late_cases > 0)
        $display(
            "stuck-on later in a release: %0d detected, worst %0d clocks after the stick, %0d beyond the specification's T + (check - start)",
            late_cases,
            late_worst,
            late_over_spec
        );
      if (soff_cases > 0 && random_runs)
        report.target($sformatf(
                      "brake stuck-off switch and open feedback wire detected within the settle time: %0d of %0d exactly SETTLE_TIME after the turn-on, worst %0d clocks (make test, bench brake_top)",
                      soff_exact,
                      soff_cases,
                      soff_worst
                      ));
      $display("coil: energized %0d cycles, lifted %0d cycles, drop-outs in a test pulse %0d",
               coil.energized_cycles, coil.lifted_cycles, tp_dropouts);
    endfunction

    // The separator before the next item of a list (a string, not a
    // literal: the simulator pads a literal "" in a ?: to the other's width).
    static function string sep(string list);
      string text;
      text = "";
      if (list.len() > 0) text = ", ";
      return text;
    endfunction

    function string cause_list();
      string text;
      text = "";
      for (int i = 1; i < NUM_CAUSES; i++)
      text = {text, $sformatf("%s%s %0d", sep(text), cause_name(i), cause_seen[i])};
      return text;
    endfunction
  endclass

  // The tests: constrained-random rounds and the directed corners.
  class brake_tests extends brake_env;

    function new(virtual brake_tb_if vif_in, virtual cmn_bus_if bvif_in, string name);
      super.new(vif_in, bvif_in, name);
    endfunction

    // Power-on: the reset asserts just after time 0 (an asynchronous reset
    // with a falling edge, so the random initial state is cleared at once)
    // and is released between edges after one to four of them.
    task automatic power_on();
      request_reset($urandom_range(4, 1));
      run(12);
    endtask

    // The figures of a directed test (spec formula) against the block.
    function void expect_cycle(string what, longint signed got, longint signed want);
      expect_true(got == want, $sformatf(
                  "%s in cycle %0d, the specification gives %0d", what, got, want));
    endfunction

    // ---------------------------------------------------------------------
    // Constrained-random rounds
    // ---------------------------------------------------------------------
    task automatic random_round(int unsigned round_idx);
      int unsigned scenario;
      int unsigned skew;
      int unsigned dur;
      int unsigned chunk;
      int ch;
      bit a_first;
      // Engage both, with skew; the coil repaired while engaged.
      bus_rate = 0;
      a_first  = 1'($urandom_range(1, 0));
      plan_commands(1'b0, $urandom_range(6, 0), a_first);
      drain(F_C + 8);
      repair_coil();
      coil.sw_a.delay = $urandom_range(2, 0);
      coil.sw_b.delay = $urandom_range(2, 0);
      coil.sw_a.chatter_len = $urandom_range(4, 1);
      coil.sw_b.chatter_len = $urandom_range(4, 1);
      if (round_idx == 0 || $urandom_range(2, 0) == 0) begin
        if (!prog.randomize()) report.error("program randomize() failed");
        plan_program(prog);
      end
      drain(2);
      heartbeat_safe();
      run(F_C + model.copy[0][T_SETTLE] + 8);
      // Clears, wrong ones first sometimes.
      case ($urandom_range(
          5, 0
      ))
        0: plan_req(wr(A_CLEAR, KEY ^ (32'h1 << $urandom_range(31, 0))), 1);
        1: plan_req(wr(A_CLEAR, KEY, 4'($urandom_range(14, 0))), 1);
        default: ;
      endcase
      plan_req(wr(A_CLEAR, KEY));
      plan_req(wr(A_STATUS, 32'($urandom)));
      drain(2);
      scenario = $urandom_range(21, 0);
      ch = $urandom_range(1, 0);
      if (scenario == 17 || scenario == 1) begin
        // Stuck on at the turn-on, found by the test pulse: a pulse shorter
        // than the settle time, or the readback would find it first.
        scenario = 1;
        if (model.copy[ch][T_SETTLE] < 20) plan_req(wr(A_SETTLE, 32'd20));
        plan_req(wr(A_TP_WIDTH, 32'($urandom_range(12, 2))));
        drain(2);
      end
      if (scenario == 18) begin
        // B stuck on, found by its test pulse: a pull-in past the check.
        scenario = 1;
        ch = 1;
        plan_req(wr(A_PULLIN, 32'(model.copy[1][T_TP_PERIOD]) + 300));
        if (model.copy[ch][T_SETTLE] < 20) plan_req(wr(A_SETTLE, 32'd20));
        plan_req(wr(A_TP_WIDTH, 32'($urandom_range(12, 2))));
        drain(2);
      end
      // Faults armed while engaged.
      case (scenario)
        1: arm_stuck_on(ch);
        2: begin
          set_coil_fault(ch, brake_tb_coil_pkg::SW_STUCK_OFF);
          soff_armed[ch] = 1'b1;
        end
        3: begin
          set_coil_fault(ch, brake_tb_coil_pkg::SW_OPEN_FB);
          soff_armed[ch] = 1'b1;
        end
        4: set_coil_fault(ch, brake_tb_coil_pkg::SW_FB_HIGH);
        5: set_coil_fault(ch, brake_tb_coil_pkg::SW_CHATTER);
        default: ;
      endcase
      run($urandom_range(20, 1));
      // Release with skew: mostly within DISC_TIME, sometimes beyond.
      if (scenario == 6) skew = int'(model.copy[0][T_DISC]) + $urandom_range(5, 1);
      else if ($urandom_range(3, 0) == 0) skew = $urandom_range(int'(model.copy[0][T_DISC]) + 2, 0);
      else skew = $urandom_range(3, 0);
      plan_commands(1'b1, skew, 1'($urandom_range(1, 0)));
      bus_rate = $urandom_range(15, 0);
      // The release: one to three test periods, events in it.
      dur = $urandom_range(int'(model.copy[0][T_TP_PERIOD]) * 3 + 400, 300);
      if (scenario == 1) dur += int'(model.copy[ch][T_TP_PERIOD]) + 300;
      chunk = $urandom_range(dur, 1);
      run(chunk);
      case (scenario)
        7: begin
          // Stuck on later in the release, while the switch is on.
          if (model.sw(ch)) begin
            set_coil_fault(ch, brake_tb_coil_pkg::SW_STUCK_ON);
            late_cycle[ch]  = longint'(cyc);
            late_period[ch] = model.copy[ch][T_TP_PERIOD];
          end
        end
        8: set_coil_fault(ch, brake_tb_coil_pkg::SW_OPEN_FB);
        9: set_coil_fault(ch, brake_tb_coil_pkg::SW_STUCK_OFF);
        10: hb_run = 1'b0;
        11: plan_glitch($urandom_range(1, 0), $urandom_range(F_C - 1, 1));
        12: plan_glitch($urandom_range(1, 0), $urandom_range(F_C + 3, 1));
        13:
        plan_commands(1'b0, $urandom_range(int'(model.copy[0][T_DISC]) + 3, 0), 1'($urandom_range(
                      1, 0)));
        14: begin
          // Timing writes while released (both copies change together).
          if (!prog.randomize()) report.error("program randomize() failed");
          plan_program(prog);
        end
        15: if (allow_resets && $urandom_range(3, 0) == 0) request_reset($urandom_range(3, 1));
        default: ;
      endcase
      run(dur - chunk + 1);
      // Engage with skew.
      bus_rate = 0;
      plan_commands(1'b0, $urandom_range(int'(model.copy[0][T_DISC]) + 4, 0), 1'($urandom_range(1, 0
                    )));
      drain(F_C + 6);
      hb_run = 1'b1;
      heartbeat_safe();
      if (scenario == 16 && allow_resets) begin
        // Lock, then writes that must fail, then a reset ends the lock.
        plan_req(wr(A_CTRL, 32'h1), 0);
        plan_req(wr(A_PULLIN, 32'd300), 1);
        plan_req(wr(A_CTRL, 32'h0), 1);
        plan_req(wr(A_STATUS, 32'h3FF), 0);
        drain(2);
        reset_in_operation($urandom_range(3, 1));
      end
      if (allow_resets && $urandom_range(24, 0) == 0) reset_in_operation($urandom_range(3, 1));
    endtask

    task automatic test_random(int unsigned rounds);
      for (int unsigned r = 0; r < rounds; r++) random_round(r);
    endtask

    // ---------------------------------------------------------------------
    // Directed corners
    // ---------------------------------------------------------------------
    // Commands changing in the same cycle, one cycle apart, two apart with
    // DISC_TIME at its floor of 1.
    task automatic test_same_cycle();
      longint signed c;
      longint signed t_on;
      longint signed t_off;
      test_name = "same_cycle";
      start_clean(1);
      release_both(c, t_on);
      expect_cycle("both switches on after a release in one cycle", t_on, c + 4 + F_C);
      expect_true(vif.cb.sw_b === 1'b1, "sw_b not on with sw_a");
      run(50);
      plan_commands(1'b0, 0, 1'b1);
      tick();
      c = longint'(cyc);
      wait_pin("sw_a", 1'b0, F_C + 20, t_off);
      expect_cycle("both switches off after an engage in one cycle", t_off, c + 3 + F_C);
      expect_true(vif.cb.sw_b === 1'b0, "sw_b not off with sw_a");
      run(10);
      expect_true(vif.cb.fault === 1'b0, "fault after commands changing in the same cycle");
      // One cycle apart (release and engage): a discrepancy of one cycle is
      // tolerated at DISC_TIME 1.
      plan_commands(1'b1, 1, 1'b1);
      tick();
      c = longint'(cyc);
      wait_pin("sw_a", 1'b1, F_C + 20, t_on);
      expect_cycle("switches on after a release one cycle apart", t_on, c + 5 + F_C);
      run(30);
      plan_commands(1'b0, 1, 1'b0);
      tick();
      c = longint'(cyc);
      wait_pin("sw_a", 1'b0, F_C + 20, t_off);
      expect_cycle("switches off after the first engage", t_off, c + 3 + F_C);
      run(10);
      expect_true(vif.cb.fault === 1'b0, "fault after commands one cycle apart at DISC_TIME 1");
      // Two cycles apart: the discrepancy's second cycle is the detection.
      plan_commands(1'b1, 2, 1'b1);
      tick();
      c = longint'(cyc);
      wait_pin("fault", 1'b1, F_C + 20, t_on);
      expect_cycle("fault_o after a discrepancy of two cycles at DISC_TIME 1", t_on, c + 4 + F_C);
      expect_true(vif.cb.sw_a === 1'b0 && vif.cb.sw_b === 1'b0,
                  "a switch on with the discrepancy fault");
      run(10);
      expect_true(vif.cb.sw_a === 1'b0 && vif.cb.sw_b === 1'b0,
                  "a switch on after the discrepancy fault");
    endtask

    // A discrepancy of exactly DISC_TIME cycles, then DISC_TIME + 1, on a
    // release and on an engage.
    task automatic test_disc_limit();
      longint signed c;
      longint signed t;
      int unsigned   disc;
      test_name = "disc_limit";
      disc = $urandom_range(40, 10);
      start_clean(disc);
      plan_commands(1'b1, disc, 1'b1);
      tick();
      c = longint'(cyc);
      wait_pin("sw_a", 1'b1, disc + F_C + 20, t);
      expect_cycle("switches on after a skew of exactly DISC_TIME", t,
                   c + longint'(disc) + 4 + F_C);
      expect_true(vif.cb.fault === 1'b0, "fault at a discrepancy of exactly DISC_TIME");
      run(40);
      // Engage with the same skew: off at the first engage, no fault.
      plan_commands(1'b0, disc, 1'b0);
      tick();
      c = longint'(cyc);
      wait_pin("sw_b", 1'b0, F_C + 20, t);
      expect_cycle("switches off at the first engage", t, c + 3 + F_C);
      run(disc + F_C + 10);
      expect_true(vif.cb.fault === 1'b0, "fault at an engage skew of exactly DISC_TIME");
      // One more cycle of skew: the detection in the (DISC_TIME + 1)-th cycle.
      plan_commands(1'b1, disc + 1, 1'b0);
      tick();
      c = longint'(cyc);
      wait_pin("fault", 1'b1, disc + F_C + 20, t);
      expect_cycle("fault_o after a release skew of DISC_TIME + 1", t,
                   c + longint'(disc) + 3 + F_C);
      plan_read(A_CAUSE, 32'h6);
      drain(4);
      // An engage skew of DISC_TIME + 1 from a clean release.
      start_clean(disc);
      plan_commands(1'b1, 0, 1'b1);
      run(F_C + 40);
      plan_commands(1'b0, disc + 1, 1'b1);
      tick();
      c = longint'(cyc);
      wait_pin("fault", 1'b1, disc + F_C + 20, t);
      expect_cycle("fault_o after an engage skew of DISC_TIME + 1", t,
                   c + longint'(disc) + 3 + F_C);
      drain(4);
    endtask

    // Pull-in and hold: on from r + 2, B's first on-interval P + D S, then
    // off (32 - D) S and on D S.
    task automatic test_pullin_hold();
      longint signed c;
      longint signed t_on;
      longint signed t;
      longint signed t2;
      int unsigned   pullin;
      int unsigned   hold_step;
      int unsigned   duty;
      test_name = "pullin_hold";
      pullin = $urandom_range(400, 128);
      hold_step = $urandom_range(24, 16);
      duty = $urandom_range(24, 8);
      start_clean(64, 32, pullin, hold_step, duty, 1 << 20, 8, 4096);
      release_both(c, t_on);
      expect_cycle("switch on after the release", t_on, c + 4 + F_C);
      wait_pin("sw_b", 1'b0, pullin + duty * hold_step + 10, t);
      expect_cycle("end of B's first on-interval (pull-in then D S)", t,
                   t_on + pullin + duty * hold_step);
      wait_pin("sw_b", 1'b1, 32 * hold_step + 10, t2);
      expect_cycle("end of B's off-interval ((32 - D) S)", t2, t + (32 - duty) * hold_step);
      wait_pin("sw_b", 1'b0, 32 * hold_step + 10, t);
      expect_cycle("end of B's on-interval (D S)", t, t2 + duty * hold_step);
      expect_true(vif.cb.sw_a === 1'b1, "sw_a not on through the hold");
      plan_read(A_STATE, 32'h0000_0F1A, 32'h0000_0FCF);
      drain(2);
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 8);
    endtask

    // A test pulse in the pull-in: A off for W cycles from r + Q + 2, B
    // from r + Q + H + 2; no fault.
    task automatic test_tp_pullin();
      longint signed c;
      longint signed t_on;
      longint signed t;
      int unsigned   period;
      int unsigned   width;
      test_name = "tp_pullin";
      period = 1024 + 4 * $urandom_range(200, 0);
      width = $urandom_range(30, 2);
      start_clean(64, 40, period + 500, 16, 16, period, width, 4096);
      release_both(c, t_on);
      wait_pin("sw_a", 1'b0, period, t);
      expect_cycle("A's test pulse in the pull-in", t, t_on - 2 + (period >> 2) + 2);
      wait_pin("sw_a", 1'b1, width + 4, t);
      expect_cycle("end of A's test pulse", t, t_on - 2 + (period >> 2) + 2 + width);
      wait_pin("sw_b", 1'b0, period, t);
      expect_cycle("B's test pulse in the pull-in", t,
                   t_on - 2 + (period >> 2) + (period >> 1) + 2);
      wait_pin("sw_b", 1'b1, width + 4, t);
      expect_cycle("end of B's test pulse", t,
                   t_on - 2 + (period >> 2) + (period >> 1) + 2 + width);
      expect_true(vif.cb.fault === 1'b0, "fault after healthy test pulses in the pull-in");
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 8);
    endtask

    // A release ending in a check window cancels the check; a release
    // ending in a test pulse; the schedule restarts with the next release.
    task automatic test_tp_hold_end();
      longint signed c;
      longint signed t_on;
      longint signed t;
      longint signed r;
      int unsigned   period;
      test_name = "tp_hold_end";
      period = 1024;
      // Engage while A's pulse is on: no fault, the next release restarts.
      start_clean(64, 40, 128, 16, 16, period, 16, 4096);
      release_both(c, t_on);
      r = t_on - 2;
      wait_pin("sw_a", 1'b0, period, t);
      // The engage reaches the switches 3 + F_C cycles after its sample,
      // inside the 16-cycle pulse when sampled now.
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 30);
      expect_true(vif.cb.fault === 1'b0, "fault after a release ending in a test pulse");
      release_both(c, t_on);
      wait_pin("sw_a", 1'b0, period, t);
      expect_cycle("A's first pulse of the next release", t, t_on + (period >> 2));
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 30);
      // A stuck on, the release ending one cycle before A's check: CAUSE
      // must hold the readback's detection after the engage, not tp_a.
      start_clean(64, 40, 128, 16, 16, period, 8, 4096);
      arm_stuck_on(0);
      release_both(c, t_on);
      r = t_on - 2;
      // Check cycle of A: r + H; the engage sampled at the end of c_e turns
      // the view in c_e + 2 + F_C; make that r + H (go 0 there, run 0 in the
      // next cycle, so the check cycle itself sees run 1?) - the release
      // ends in the check cycle's predecessor: release_X falls in r + H - 1.
      run(int'(r + (period >> 1) - 1 - (2 + F_C) - longint'(cyc)) - 1);
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 60);
      expect_true(vif.cb.fault === 1'b1, "no fault with A stuck on after the engage");
      plan_read(A_CAUSE, 32'h008);
      drain(4);
    endtask

    // Stuck-on at the turn-on: A in r + H, B in r + T (fault_o one later).
    task automatic test_stuck_on();
      longint signed c;
      longint signed t_on;
      longint signed t;
      int unsigned   period;
      test_name = "stuck_on";
      for (int ch = 0; ch < 2; ch++) begin
        period = 1024 + 4 * $urandom_range(300, 0);
        // B stays in the pull-in past its check: the hold chop's stable
        // points would find it stuck on first (in its first off-interval).
        start_clean(64, 40, ch ? period + 200 : 200, 16, 16, period, 8, 8192);
        arm_stuck_on(ch);
        release_both(c, t_on);
        wait_pin("fault", 1'b1, period + 10, t);
        expect_cycle($sformatf("fault_o of switch %s stuck on from its turn-on", ch ? "B" : "A"), t,
                     t_on - 2 + (ch ? period : period >> 1) + 1);
        expect_true(t - t_on <= period, "stuck-on switch not found within one test period");
        plan_read(A_CAUSE, ch ? 32'h040 : 32'h020);
        drain(2);
        plan_commands(1'b0, 0, 1'b1);
        drain(F_C + 8);
      end
    endtask

    // Stuck on later in a release, just after its test pulse passed: the
    // next check finds it, T + (check - start) cycles at most after the
    // stick (rule 11); A in r + T + H, B in r + 2 T.
    task automatic test_stuck_late();
      longint signed c;
      longint signed t_on;
      longint signed t;
      longint signed stick;
      int unsigned   period;
      int unsigned   width;
      test_name = "stuck_late";
      for (int ch = 0; ch < 2; ch++) begin
        period = 1024 + 4 * $urandom_range(200, 0);
        width  = 8;
        start_clean(64, 40, 3 * period, 16, 16, period, width, 8192);
        release_both(c, t_on);
        // The pulse of this switch ends (its feedback was seen low): stick.
        wait_pin(ch ? "sw_b" : "sw_a", 1'b0, period + 10, t);
        wait_pin(ch ? "sw_b" : "sw_a", 1'b1, width + 4, t);
        set_coil_fault(ch, brake_tb_coil_pkg::SW_STUCK_ON);
        stick = longint'(cyc);
        wait_pin("fault", 1'b1, 2 * period, t);
        expect_cycle($sformatf("fault_o of switch %s stuck on after its pulse", ch ? "B" : "A"), t,
                     t_on - 2 + period + (ch ? period : period >> 1) + 1);
        expect_true(t - 1 - stick <= longint'(period) + tpulse_model::check_of(ch == 1, period
                    ) - longint'(tpulse_model::start_of(ch == 1, period)),
                    "a late stuck-on switch found beyond T + (check - start)");
        $display("stuck_late: switch %s stuck %0d cycles after its turn-on, found %0d cycles later",
                 ch ? "B" : "A", stick - t_on, t - 1 - stick);
        plan_read(A_CAUSE, ch ? 32'h040 : 32'h020);
        drain(2);
        plan_commands(1'b0, 0, 1'b1);
        drain(F_C + 8);
      end
    endtask

    // Stuck-off switch and open feedback wire: c + SETTLE_TIME.
    task automatic test_stuck_off();
      longint signed c;
      longint signed t_on;
      longint signed t;
      int unsigned   settle;
      test_name = "stuck_off";
      for (int idx = 0; idx < 4; idx++) begin
        int ch;
        ch = idx % 2;
        settle = $urandom_range(100, 8);
        start_clean(64, settle, 200, 16, 16, 2048, 8, 8192);
        set_coil_fault(ch,
                       idx < 2 ? brake_tb_coil_pkg::SW_STUCK_OFF : brake_tb_coil_pkg::SW_OPEN_FB);
        soff_armed[ch] = 1'b1;
        run(20);
        release_both(c, t_on);
        wait_pin("fault", 1'b1, settle + 10, t);
        expect_cycle($sformatf(
                     "fault_o of switch %s %s",
                     ch ? "B" : "A",
                     idx < 2 ? "stuck off" : "with an open feedback wire"
                     ), t, t_on + settle + 1);
        plan_read(A_CAUSE, ch ? 32'h010 : 32'h008);
        drain(2);
        plan_commands(1'b0, 0, 1'b1);
        drain(F_C + 8);
      end
    endtask

    // Feedback stuck high while engaged: the readback fault once the
    // filtered feedback is 1 (the switch has been off for long).
    task automatic test_fb_high();
      longint signed c;
      longint signed t;
      test_name = "fb_high";
      for (int ch = 0; ch < 2; ch++) begin
        start_clean(64, 20, 200, 16, 16, 2048, 8, 8192);
        run(40);
        set_coil_fault(ch, brake_tb_coil_pkg::SW_FB_HIGH);
        // The coil model drives the new level in the next tick: its pin is
        // sampled first at the end of the next cycle.
        tick();
        c = longint'(cyc) + 1;
        wait_pin("fault", 1'b1, 30, t);
        expect_cycle($sformatf("fault_o of feedback %s stuck high while engaged", ch ? "B" : "A"),
                     t, c + 3 + F_F);
        plan_read(A_CAUSE, ch ? 32'h010 : 32'h008);
        drain(2);
        repair_coil();
        run(20);
      end
    endtask

    // Heartbeat: exactly HB cycles without an edge tolerated, HB + 1 not.
    task automatic test_hb_stop();
      longint signed c;
      longint signed t;
      int unsigned   hb;
      test_name = "hb_stop";
      hb = $urandom_range(200, 16);
      start_clean(64, 32, 256, 16, 16, 2048, 8, hb);
      hb_run = 1'b0;
      hb_lvl = !hb_lvl;
      tick();
      c = longint'(cyc);
      // Next toggle sampled at the end of c + HB + 1: an edge in e + HB + 1,
      // the last cycle of the tolerance, so no detection.
      run(hb);
      hb_lvl = !hb_lvl;
      tick();
      expect_true(longint'(cyc) == c + hb + 1, "bench: toggle not at c + HB + 1");
      c = longint'(cyc);
      run(4);
      expect_true(vif.cb.fault === 1'b0, "heartbeat fault after exactly HB_TIMEOUT cycles");
      // No edge after e2 = c + 2: the detection in e2 + HB + 1.
      wait_pin("fault", 1'b1, hb + 10, t);
      expect_cycle("fault_o after HB_TIMEOUT + 1 cycles without an edge", t, c + 2 + hb + 2);
      plan_read(A_CAUSE, 32'h080);
      drain(2);
      hb_run = 1'b1;
      run(10);
    endtask

    // A detection in the cycle of the release (heartbeat timed to it): the
    // switches never turn on.
    task automatic test_fault_at_release();
      longint signed c_h;
      longint signed t;
      int unsigned   hb;
      test_name = "fault_at_release";
      hb = 100;
      start_clean(64, 32, 256, 16, 16, 2048, 8, hb);
      hb_run = 1'b0;
      hb_lvl = !hb_lvl;
      tick();
      c_h = longint'(cyc);
      // Detection in c_h + 2 + HB + 1; release_X in c_r + 2 + F_C; equal for
      // c_r = c_h + HB + 1 - F_C.
      run(int'(c_h + hb + 1 - F_C - longint'(cyc)) - 1);
      plan_commands(1'b1, 0, 1'b1);
      tick();
      expect_true(longint'(cyc) == c_h + hb + 1 - F_C, "bench: release not at the planned cycle");
      t = 0;
      for (int i = 0; i < F_C + 20; i++) begin
        tick();
        if (vif.cb.sw_a === 1'b1 || vif.cb.sw_b === 1'b1) t++;
      end
      expect_true(t == 0, "a switch turned on in the cycle of a detection");
      expect_true(vif.cb.fault === 1'b1, "no fault from the heartbeat");
      plan_read(A_CAUSE, 32'h080);
      drain(2);
      hb_run = 1'b1;
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 8);
    endtask

    // Restart interlock: clear refused while a command asks for release,
    // wrong keys, partial strobes; clear then release.
    task automatic test_clear_release();
      longint signed c;
      longint signed t;
      test_name = "clear_release";
      start_clean();
      // A fault while released (heartbeat), commands stay at release.
      plan_commands(1'b1, 0, 1'b1);
      run(F_C + 30);
      plan_req(wr(A_HB, 32'd16));
      hb_run = 1'b0;
      drain(40);
      expect_true(vif.cb.fault === 1'b1, "no heartbeat fault");
      hb_run  = 1'b1;
      hb_half = 4;
      plan_req(wr(A_HB, 32'd4096));
      drain(4);
      plan_req(wr(A_CLEAR, KEY), 1);
      drain(3);
      expect_true(vif.cb.fault === 1'b1, "fault cleared while both commands ask for release");
      // One command at engage, the other still at release.
      plan_commands(1'b0, 0, 1'b1);
      cmd_plan[1].delete();
      run(F_C + 4);
      plan_req(wr(A_CLEAR, KEY), 1);
      drain(3);
      expect_true(vif.cb.fault === 1'b1, "fault cleared while one command asks for release");
      plan_commands(1'b0, 0, 1'b0);
      run(F_C + 4);
      plan_req(wr(A_CLEAR, KEY ^ 32'h0000_0100), 1);
      plan_req(wr(A_CLEAR, KEY, 4'h7), 1);
      plan_req(wr(A_CLEAR, KEY, 4'h0), 1);
      plan_req(wr(A_CLEAR, 32'h0), 1);
      drain(3);
      expect_true(vif.cb.fault === 1'b1, "fault cleared by a wrong key");
      plan_read(A_CAUSE, 32'h080);
      plan_req(wr(A_CLEAR, KEY), 0);
      drain(1);
      expect_true(vif.cb.fault === 1'b0, "fault_o not 0 in the cycle after the accepted clear");
      plan_read(A_CAUSE, 32'h0);
      drain(20);
      expect_true(vif.cb.sw_a === 1'b0 && vif.cb.sw_b === 1'b0, "a switch on after a clear");
      release_both(c, t);
      expect_cycle("switch on after clear and release", t, c + 4 + F_C);
      // A clear with no fault latched is accepted and changes nothing.
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 8);
      plan_req(wr(A_CLEAR, KEY), 0);
      drain(3);
      expect_true(vif.cb.fault === 1'b0, "fault after a clear with none latched");
    endtask

    // Every bad bus access, the clamps, the lock.
    task automatic test_bad_bus();
      test_name = "bad_bus";
      start_clean();
      plan_read(A_ID, 32'h4252_0001);
      plan_req(rd(12'h01C), 1);
      plan_req(wr(12'h01C, 32'h1), 1);
      plan_req(rd(12'h040), 1);
      plan_req(wr(12'h040, 32'h1), 1);
      plan_req(rd(12'h100), 1);
      plan_req(rd(12'hFFC), 1);
      plan_req(wr(12'hFFC, 32'hFFFF_FFFF), 1);
      plan_req(rd(12'h7FF), 1);
      plan_req(wr(A_ID, 32'h0), 1);
      plan_req(wr(A_ID, 32'h0, 4'h0), 1);
      plan_req(wr(A_CAUSE, 32'h0), 1);
      plan_req(wr(A_STATE, 32'hFFFF), 1);
      plan_req(wr(A_STATE, 32'h0, 4'h0), 1);
      plan_read(A_CLEAR, 32'h0);
      // Clamps: below the floor, above the ceiling, bits above the field.
      plan_req(wr(A_PULLIN, 32'd5), 0);
      plan_read(A_PULLIN, TB_CFG.pullin_min);
      plan_req(wr(A_DUTY, 32'd40), 0);
      plan_read(A_DUTY, TB_CFG.duty_max);
      plan_req(wr(A_DUTY, 32'hFFFF_FF0C), 0);
      plan_read(A_DUTY, 32'd12);
      plan_req(wr(A_SETTLE, 32'd1000), 0);
      plan_read(A_SETTLE, TB_CFG.settle_max);
      plan_req(wr(A_TP_WIDTH, 32'd0), 0);
      plan_read(A_TP_WIDTH, TB_CFG.tp_width_min);
      plan_req(wr(A_HB, 32'hF000_0000), 0);
      plan_read(A_HB, TB_CFG.hb_min);
      plan_req(wr(A_HB, 32'd4096), 0);
      plan_req(wr(A_STEP, 32'h0001_0010), 0);
      plan_read(A_STEP, 32'h0010);
      plan_req(wr(A_DISC, 32'h0000_1234, 4'h1), 0);
      plan_read(A_DISC, 32'h34 < TB_CFG.disc_min ? TB_CFG.disc_min : 32'h34);
      plan_req(wr(A_DISC, 32'h0000_0000, 4'h0), 0);
      plan_read(A_DISC, 32'h34);
      // CTRL with bit 0 clear: no change, no error; then the lock.
      plan_req(wr(A_CTRL, 32'hFFFF_FFFE), 0);
      plan_read(A_CTRL, 32'h0);
      plan_req(wr(A_CTRL, 32'h1, 4'h2), 0);
      plan_read(A_CTRL, 32'h0);
      plan_req(wr(A_CTRL, 32'h1), 0);
      plan_read(A_CTRL, 32'h1);
      for (int i = 0; i < 8; i++) begin
        plan_req(wr(timing_addr(i), 32'd300), 1);
        plan_req(wr(timing_addr(i), 32'd300, 4'h0), 1);
      end
      plan_req(wr(A_CTRL, 32'h0), 1);
      plan_req(wr(A_CTRL, 32'h1), 1);
      plan_read(A_DISC, 32'h34);
      plan_req(wr(A_STATUS, 32'h3FF), 0);
      plan_req(wr(A_IRQ_EN, 32'h3FF), 0);
      plan_read(A_IRQ_EN, 32'h3FF);
      plan_req(wr(A_CLEAR, KEY), 0);
      plan_read(A_STATE, 32'h0000_8000, 32'h0000_80FF);
      plan_req(wr(A_IRQ_EN, 32'h0), 0);
      drain(4);
      reset_in_operation(2);
      plan_read(A_CTRL, 32'h0);
      plan_read(A_STATUS, 32'h001);
      plan_read(A_CAUSE, 32'h001);
      plan_read(A_PULLIN, TB_CFG.pullin_reset);
      drain(4);
    endtask

    // Reset in operation in the hold: switches 0 at once, latches set, POR.
    task automatic test_reset_op();
      longint signed c;
      longint signed t;
      test_name = "reset_op";
      start_clean();
      release_both(c, t);
      run(400);
      expect_true(vif.cb.sw_a === 1'b1, "not released before the reset");
      request_reset(2);
      tick();
      expect_true(vif.cb.sw_a === 1'b0 && vif.cb.sw_b === 1'b0 && vif.cb.fault === 1'b1,
                  "switches not off and fault_o not 1 in the cycle of the reset");
      run(12);
      plan_read(A_STATUS, 32'h001);
      plan_read(A_CAUSE, 32'h001);
      plan_read(A_STATE, 32'h0000_0F00 | 32'h0000_00C0, 32'h0000_0FFF);
      drain(20);
      expect_true(vif.cb.sw_a === 1'b0, "a switch on after a reset without a clear");
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 8);
      plan_req(wr(A_CLEAR, KEY), 0);
      drain(3);
      release_both(c, t);
      expect_cycle("switch on after reset, clear and release", t, c + 4 + F_C);
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 8);
    endtask

    // The pins while a reset is applied (Interfaces): both switches off,
    // fault_o 1 (the latches are set by the reset), irq_o and the response 0.
    function void expect_pins_in_reset(string when);
      expect_true(
          vif.sw_a === 1'b0 && vif.sw_b === 1'b0 && vif.fault === 1'b1 &&
                      vif.irq === 1'b0 && bvif.rsp.valid === 1'b0,
          $sformatf(
          "%s: sw_a %b sw_b %b fault %b irq %b rsp.valid %b; 0 0 1 0 0 due",
          when,
          vif.sw_a,
          vif.sw_b,
          vif.fault,
          vif.irq,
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
          expect_true((vif.sw_a === 1'b1 || vif.sw_b === 1'b1) && vif.fault === 1'b0, $sformatf(
                      "sw_a %b sw_b %b fault %b just before the reset pulse: released and no fault due",
                      vif.sw_a,
                      vif.sw_b,
                      vif.fault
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
      model.reset();
      rst_quiet_left = 4;
      resets++;
    endtask

    // A reset pulse shorter than a cycle between two edges, in the hold
    // with the coil energized, after 20 cycles with no bus request:
    // switches off and fault_o 1 at once, requests dropped up to the second
    // edge after the pulse and answered from the third, reset values, and
    // the restart interlock: engage, clear, release as after any reset.
    task automatic test_reset_glitch();
      longint signed c;
      longint signed t;
      test_name = "reset_glitch";
      bus_rate  = 0;
      start_clean(40, 20, 300, 20, 12);
      release_both(c, t);
      run(400);
      expect_true(vif.cb.sw_a === 1'b1, "not released before the reset pulse");
      drain(20);
      reset_glitch_pulse();
      // No request at the first edge after the pulse; a read of ID at the
      // second (the block is still in reset there) and at the third (the
      // first edge to sample the bus).
      plan_idle(1);
      plan_req(rd(A_ID));
      plan_read(A_ID, 32'h4252_0001);
      for (int unsigned edge_idx = 1; edge_idx <= 4; edge_idx++) begin
        tick();
        expect_true(vif.cb.sw_a === 1'b0 && vif.cb.sw_b === 1'b0 && vif.cb.fault === 1'b1,
                    $sformatf(
                    "edge %0d after the reset pulse: sw_a %b sw_b %b fault %b; 0 0 1 due",
                    edge_idx,
                    vif.cb.sw_a,
                    vif.cb.sw_b,
                    vif.cb.fault
                    ));
        if (edge_idx < 4) begin
          expect_true(bvif.cb.rsp.valid === 1'b0, $sformatf(
                      "edge %0d after the reset pulse: a response to a request the block had to drop",
                      edge_idx
                      ));
        end else begin
          expect_true(bvif.cb.rsp.valid === 1'b1, "no response to the read at the third edge");
        end
      end
      run(8);
      plan_read(A_STATUS, 32'h001);
      plan_read(A_CAUSE, 32'h001);
      plan_read(A_CTRL, 32'h0);
      plan_read(A_IRQ_EN, 32'h0);
      plan_read(A_DISC, TB_CFG.disc_reset);
      plan_read(A_SETTLE, TB_CFG.settle_reset);
      plan_read(A_PULLIN, TB_CFG.pullin_reset);
      plan_read(A_STEP, TB_CFG.step_reset);
      plan_read(A_DUTY, TB_CFG.duty_reset);
      drain(20);
      expect_true(vif.cb.sw_a === 1'b0, "a switch on after a reset pulse without a clear");
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 8);
      plan_req(wr(A_CLEAR, KEY), 0);
      drain(3);
      release_both(c, t);
      expect_cycle("switch on after the reset pulse, clear and release", t, c + 4 + F_C);
      plan_commands(1'b0, 0, 1'b1);
      drain(F_C + 8);
    endtask

    task automatic run_directed(string name);
      case (name)
        "same_cycle": test_same_cycle();
        "disc_limit": test_disc_limit();
        "pullin_hold": test_pullin_hold();
        "tp_pullin": test_tp_pullin();
        "tp_hold_end": test_tp_hold_end();
        "stuck_on": test_stuck_on();
        "stuck_late": test_stuck_late();
        "stuck_off": test_stuck_off();
        "fb_high": test_fb_high();
        "hb_stop": test_hb_stop();
        "fault_at_release": test_fault_at_release();
        "clear_release": test_clear_release();
        "bad_bus": test_bad_bus();
        "reset_op": test_reset_op();
        "reset_glitch": test_reset_glitch();
        default: report.error($sformatf("unknown test %s", name));
      endcase
    endtask

    // The whole run: power-on, the test, the figures and the verdict.
    task automatic main();
      string name;
      int unsigned rounds;
      bit conditions;
      if (!$value$plusargs("test=%s", name)) name = "random";
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
      test_name = name;
      power_on();
      if (name == "random") begin
        test_random(rounds);
      end else if (name == "all") begin
        string names[$] = '{
            "same_cycle",
            "disc_limit",
            "pullin_hold",
            "tp_pullin",
            "tp_hold_end",
            "stuck_on",
            "stuck_late",
            "stuck_off",
            "fb_high",
            "hb_stop",
            "fault_at_release",
            "clear_release",
            "bad_bus",
            "reset_op"
        };
        foreach (names[i]) begin
          run_directed(names[i]);
          reset_in_operation($urandom_range(3, 1));
        end
      end else begin
        run_directed(name);
      end
      run(20);
      test_name = name;
      print_figures(name == "random");
      conditions = mismatch_cycles == 0 && uncommanded_cycles == 0 && unqualified_cycles == 0;
      if (name == "random") begin
        conditions &= worst_off_clocks >= 0 && worst_off_clocks <= int'(REQUIRED_OFF_CLOCKS);
        conditions &= cov_releases > 0 && cov_holds > 0 && cov_tpulses > 0 && cov_clears > 0;
        for (int i = 1; i < 8; i++) begin
          if (cause_seen[i] == 0) begin
            report.error($sformatf("cause %s never detected in the run", cause_name(i)));
          end
        end
      end else begin
        conditions &= directed_checks > 0 && directed_failures == 0;
      end
      report.finish($sformatf(
                    ", %0d cycles, %0d directed checks, %0d resets", cyc, directed_checks, resets),
                    conditions);
    endtask
  endclass

endpackage
