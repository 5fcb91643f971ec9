// Environment of the wdog top-level bench: the model stepped at every edge,
// the scoreboard (responses, irq_o, rst_req_o, the handshake outputs), the
// ledgers of the three targets, software's register traffic (services of
// every kind, lock attempts, cause clears, bad accesses, counter reads),
// clock stops, resets in operation and the directed corners.
package wdog_top_pkg;

  import wdog_model_pkg::*;

  typedef cmn_pkg::reg_req_t reg_req_t;
  typedef cmn_pkg::reg_rsp_t reg_rsp_t;

  // Allowed ranges, from the specification (Architecture, Command channel
  // and Snapshot channel, Latency; the targets):
  // - a command is captured 3 watchdog edges after its write's bus edge
  //   (4 with a late synchronizer); a service crosses in at most 4;
  localparam int unsigned CAPTURE_MIN = 3;
  localparam int unsigned CAPTURE_MAX = 4;
  // - rst_req_o is high within 2 watchdog clocks of the violating event;
  localparam int unsigned RESPONSE_MAX = 2;
  // - COUNT is the counter of one watchdog cycle at most 5 watchdog plus
  //   8 bus clocks before the read's request cycle (both clocks running).
  localparam int unsigned AGE_WD = 5;
  localparam int unsigned AGE_BUS = 8;

  localparam wdog_pkg::wdog_cfg_t TB_CFG = wdog_pkg::WDOG_CFG_DEFAULT;

  // One epoch's configuration, drawn by the constraint solver (once an
  // epoch: randomize() is slow in this simulator).
  class wdog_plan;
    rand bit [23:0] reload;
    rand bit [23:0] window;
    rand bit [23:0] warn;
    rand bit [15:0] resp;
    rand bit [15:0] clkmon;
    rand bit [2:0] irq_en;
    rand bit [1:0] window_kind;
    rand bit [1:0] warn_kind;
    // The snapshot period in bus clocks at this ratio (the monitor's limit
    // must exceed it, Architecture, Bus domain).
    int unsigned clkmon_floor;
    // The first epoch of a run has a window well below RELOAD, so that early
    // services and services at W are possible in every run.
    bit first_epoch;

    // Applied after the solver: written as a constraint beside the dist
    // constraints below, it made this simulator's randomize() fail on some
    // seeds.
    function void post_randomize();
      if (first_epoch) begin
        window_kind = 2'd0;
        if (reload < 24'd60) reload = 24'd60 + reload;
        window = 24'd1 + window % 24'd30;
        if (warn > reload) warn = 24'd0;
      end
    endfunction

    constraint c_reload {
      reload dist {
        [  24'd2 :  24'd30] :/ 5,
        [ 24'd31 : 24'd150] :/ 60,
        [24'd151 : 24'd500] :/ 35
      };
    }
    constraint c_window {
      window_kind dist {
        2'd0 := 70,
        2'd1 := 10,
        2'd2 := 10,
        2'd3 := 10
      };
      (window_kind == 2'd0) -> window inside {[24'd1 : reload]};
      (window_kind == 2'd1) -> window == 24'd0;
      (window_kind == 2'd2) -> window inside {[reload : reload + 24'd20]};
      (window_kind == 2'd3) -> window == 24'hFF_FFFF;
    }
    constraint c_warn {
      warn_kind dist {
        2'd0 := 40,
        2'd1 := 50,
        2'd2 := 10
      };
      warn_kind != 2'd3;
      (warn_kind == 2'd0) -> warn == 24'd0;
      (warn_kind == 2'd1) -> warn inside {[24'd1 : reload]};
      (warn_kind == 2'd2) -> warn inside {[reload : reload + 24'd5]};
    }
    constraint c_resp {
      resp dist {
        [ 16'd0 : 16'd15] :/ 30,
        [16'd16 : 16'd40] :/ 70
      };
    }
    constraint c_clkmon {
      clkmon dist {
        [16'(clkmon_floor) + 16'd8 : 16'(clkmon_floor) + 16'd200] :/ 90,
        [16'd0 : 16'(clkmon_floor)] :/ 10
      };
    }
  endclass

  // The test plan's cover points as covergroups, sampled from the model's
  // record of each cycle (the model equals the design in every compared
  // cycle) and from the bench's own stimulus; counted in the coverage data
  // of a --coverage-user build (make coverage), recorded nowhere otherwise.
  class wdog_cover;
    int cv_key;
    int cv_where;
    int cv_cause;
    int cv_disturb;
    int cv_error;
    int cv_ratio;

    // Each row of the key table as judged while enabled.
    covergroup cg_key;
      cp_key: coverpoint cv_key {
        bins first_key = {0};
        bins repeated_first = {1};
        bins service = {2};
        bins early = {3};
        bins second_at_zero = {4};
        bins wrong_order = {5};
        bins wrong_value = {6};
      }
    endgroup

    // Where a second key in order was judged, against the window.
    covergroup cg_window;
      cp_where: coverpoint cv_where {
        bins at_window = {0};
        bins above_by_one = {1};
        bins at_zero = {2};
        bins below_window = {3};
        bins far_above = {4};
      }
    endgroup

    // Every violation cause.
    covergroup cg_cause;
      cp_cause: coverpoint cv_cause {
        bins expire = {0}; bins early = {1}; bins badkey = {2}; bins cmp = {3}; bins bclk = {4};
      }
    endgroup

    // Clock stops, resets and ratio changes in operation.
    covergroup cg_disturb;
      cp_disturb: coverpoint cv_disturb {
        bins wd_clock_stop = {0};
        bins bus_clock_stop = {1};
        bins system_reset = {2};
        bins system_reset_in_pulse = {3};
        bins power_on_reset_alone = {4};
        bins both_resets = {5};
        bins ratio_change = {6};
      }
    endgroup

    // Every kind of bus error.
    covergroup cg_error;
      cp_error: coverpoint cv_error {
        bins unmapped = {0};
        bins read_only = {1};
        bins locked = {2};
        bins busy = {3};
        bins bad_key = {4};
        bins bad_cause_key = {5};
      }
    endgroup

    // Ratios of the clocks (watchdog period in bus periods).
    covergroup cg_ratio;
      cp_ratio: coverpoint cv_ratio {
        bins from_2 = {[2 : 3]};
        bins from_4 = {[4 : 7]};
        bins from_8 = {[8 : 13]};
        bins from_14 = {[14 : 20]};
      }
    endgroup

    function new();
      cg_key = new();
      cg_window = new();
      cg_cause = new();
      cg_disturb = new();
      cg_error = new();
      cg_ratio = new();
    endfunction

    function void judged(core_events_t ev, cnt_t window);
      bit k1;
      bit k2;
      if (ev.judged) begin
        k1 = ev.key == SERVICE_KEY1;
        k2 = ev.key == SERVICE_KEY2;
        if (k1 && !ev.was_first) cv_key = 0;
        else if (k1) cv_key = 1;
        else if (k2 && ev.was_first && ev.service) cv_key = 2;
        else if (k2 && ev.was_first && ev.early) cv_key = 3;
        else if (k2 && ev.was_first) cv_key = 4;
        else if (k2) cv_key = 5;
        else cv_key = 6;
        cg_key.sample();
        if (k2 && ev.was_first) begin
          if (ev.cnt == window) cv_where = 0;
          else if (ev.cnt == window + 1'b1) cv_where = 1;
          else if (ev.cnt == 0) cv_where = 2;
          else if (ev.cnt < window) cv_where = 3;
          else cv_where = 4;
          cg_window.sample();
        end
      end
      if (ev.expire) sample_cause(0);
      if (ev.early) sample_cause(1);
      if (ev.badkey) sample_cause(2);
      if (ev.cmp) sample_cause(3);
      if (ev.bclk) sample_cause(4);
    endfunction

    function void sample_cause(int cause);
      cv_cause = cause;
      cg_cause.sample();
    endfunction

    function void disturbed(int kind);
      cv_disturb = kind;
      cg_disturb.sample();
    endfunction

    function void error_response(int unsigned kind);
      cv_error = int'(kind);
      cg_error.sample();
    endfunction

    function void ratio(real value);
      cv_ratio = int'(value);
      cg_ratio.sample();
    endfunction
  endclass

  class wdog_env;
    virtual wdog_tb_clk_if cvif;
    virtual cmn_bus_if bvif;
    virtual wdog_tb_pins_if pvif;
    cmn_tb_pkg::cmn_tb_report report;
    cmn_tb_pkg::cmn_bus_driver drv;
    wdog_tb_clk_pkg::wdog_clk_ctrl clk;
    wdog_model model;
    wdog_plan plan;
    wdog_tb_ledger_pkg::latency_ledger capture_ledger;
    wdog_tb_ledger_pkg::latency_ledger service_ledger;
    wdog_tb_ledger_pkg::value_history counter_history;
    wdog_cover covers;
    string test_name;
    bit started;

    // Scoreboard figures.
    longint unsigned bus_checks;
    longint unsigned wd_checks;
    longint unsigned mismatch_reports;
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned error_responses;
    longint unsigned count_reads;
    longint unsigned count_torn;
    longint unsigned count_aged;
    longint unsigned count_age_checked;
    longint unsigned count_before_snapshot;

    // Violation response: watchdog edge of the violating cycle's end.
    longint unsigned viol_pending_edge;
    bit viol_pending;
    longint unsigned viol_measured;
    int worst_response;

    // Time of the last stop or reset of either clock domain: the age bound
    // holds only while both clocks run.
    time last_disturbance;
    // Watchdog edge numbers and times, for the age bound of COUNT reads.
    time wd_edge_time[$];

    // Run coverage (directed tests and the end-of-run conditions).
    longint unsigned services_in_window;
    longint unsigned services_at_window;
    longint unsigned earlies_above_window;
    longint unsigned k2_at_zero;
    longint unsigned lock_attempts;
    longint unsigned busy_writes;
    longint unsigned bad_accesses;
    longint unsigned cause_clears;
    longint unsigned upsets;
    longint unsigned sys_resets_in_pulse;
    longint unsigned epochs;

    bit dut_assertions_on;
    bit reset_controller;
    bit ratio_hold;

    function new(virtual wdog_tb_clk_if cvif_in, virtual cmn_bus_if bvif_in,
                 virtual wdog_tb_pins_if pvif_in);
      cvif = cvif_in;
      bvif = bvif_in;
      pvif = pvif_in;
      report = new("wdog_top");
      drv = new(bvif_in, report);
      clk = new(cvif_in);
      model = new(TB_CFG);
      plan = new();
      capture_ledger = new("command capture", report, CAPTURE_MIN, CAPTURE_MAX);
      service_ledger = new("service crossing", report, CAPTURE_MIN, CAPTURE_MAX);
      counter_history = new(65536);
      covers = new();
      started = 1'b0;
      bus_checks = 0;
      wd_checks = 0;
      mismatch_reports = 0;
      reads = 0;
      writes = 0;
      error_responses = 0;
      count_reads = 0;
      count_torn = 0;
      count_aged = 0;
      count_age_checked = 0;
      count_before_snapshot = 0;
      viol_pending = 1'b0;
      viol_pending_edge = 0;
      viol_measured = 0;
      worst_response = -1;
      last_disturbance = 0;
      services_in_window = 0;
      services_at_window = 0;
      earlies_above_window = 0;
      k2_at_zero = 0;
      lock_attempts = 0;
      busy_writes = 0;
      bad_accesses = 0;
      cause_clears = 0;
      upsets = 0;
      sys_resets_in_pulse = 0;
      epochs = 0;
      reset_controller = 1'b0;
      ratio_hold = 1'b0;
    endfunction

    // ---------------------------------------------------------------------
    // Model steps, called by the bench module at each edge and reset change
    // ---------------------------------------------------------------------
    function void on_resets(bit rst_n, bit por_n);
      if (!por_n) begin
        capture_ledger.flush();
        service_ledger.flush();
        viol_pending = 1'b0;
        counter_history.clear();
      end
      model.set_resets(rst_n, por_n);
      last_disturbance = $time;
    endfunction

    // +trace_from= +trace_to=: one line a bus edge in that range (diagnosis).
    longint unsigned trace_from = 0;
    longint unsigned trace_to   = 0;

    function void on_bus_edge();
      longint unsigned sent_before;
      reg_req_t req;
      req = bvif.req;
      sent_before = model.commands_sent;
      if (cvif.bus_edges + 1 >= trace_from && cvif.bus_edges + 1 <= trace_to)
        $display(
            "TRACE bus %0d t=%0t req %b%b %03h %08h %h | run %b/%b sys_ok %b busy %b locked %b valid %b req_q %b done %b en %b cnt %0d",
            cvif.bus_edges + 1,
            $time,
            req.valid,
            req.write,
            req.addr,
            req.wdata,
            req.wstrb,
            model.bus_running(),
            model.bus_por_running(),
            model.sys_ok(),
            model.busy(),
            model.locked(),
            model.s_valid_q,
            model.c_req_q,
            model.mirror_q.cmd_done,
            model.en_q,
            model.cnt_q
        );
      model.bus_edge(req);
      if (model.commands_sent != sent_before && started) begin
        capture_ledger.launch(cvif.wd_edges);
        if (model.c_cmd_q.op == OP_KEY && model.c_cmd_q.data[15:0] == SERVICE_KEY2)
          service_ledger.launch(cvif.wd_edges);
      end
    endfunction

    function void on_wd_edge();
      model.wd_edge();
      if (!model.wd_running()) return;
      wd_edge_time.push_back($time);
      if (wd_edge_time.size() > 16) void'(wd_edge_time.pop_front());
      counter_history.record(64'(model.cnt_q), cvif.wd_edges + 1);
      if (started) covers.judged(model.last_events, model.window_q);
      if (model.last_events.viol && started && !viol_pending) begin
        viol_pending = 1'b1;
        viol_pending_edge = cvif.wd_edges + 1;
      end
      if (model.last_events.judged && model.last_events.key == SERVICE_KEY2 &&
          model.last_events.was_first) begin
        if (model.last_events.cnt == 0) k2_at_zero++;
        if (model.last_events.service) services_in_window++;
        if (model.last_events.service && model.last_events.cnt == model.window_q)
          services_at_window++;
        if (model.last_events.early && model.last_events.cnt == model.window_q + 1'b1)
          earlies_above_window++;
      end
    endfunction

    // ---------------------------------------------------------------------
    // Checks, 3 units after each edge
    // ---------------------------------------------------------------------
    function void bus_check();
      reg_rsp_t rsp;
      bit bad;
      if (!started) return;
      rsp = bvif.rsp;
      bus_checks++;
      bad = rsp.valid !== model.rsp_valid || pvif.irq !== model.irq_q;
      if (model.rsp_valid) bad |= rsp.error !== model.rsp_error || rsp.rdata !== model.rsp_rdata;
      bad |= pvif.snap_new !== (model.bus_por_running() ? model.s_new_q : 1'b0);
      report.checks += 5;
      if (bad) begin
        mismatch_reports++;
        report.error($sformatf(
                     "bus edge %0d (%s): rsp %b/%b/%08h irq %b new %b; model rsp %b/%b/%08h irq %b new %b; request %s 0x%03h data %08h strb %h",
                     cvif.bus_edges,
                     test_name,
                     rsp.valid,
                     rsp.error,
                     rsp.rdata,
                     pvif.irq,
                     pvif.snap_new,
                     model.rsp_valid,
                     model.rsp_error,
                     model.rsp_rdata,
                     model.irq_q,
                     model.s_new_q,
                     model.rsp_req.write ? "write" : "read",
                     model.rsp_req.addr,
                     model.rsp_req.wdata,
                     model.rsp_req.wstrb
                     ));
      end
      if (model.rsp_valid && rsp.valid === 1'b1) begin
        if (model.rsp_req.write) writes++;
        else reads++;
        if (rsp.error === 1'b1) begin
          error_responses++;
          if (model.rsp_error) covers.error_response(model.rsp_error_kind);
        end
        if (!model.rsp_req.write && !model.rsp_error &&
            {model.rsp_req.addr[11:2], 2'b00} == REG_COUNT)
          count_read(rsp.rdata);
      end
    endfunction

    // A COUNT read: the value must be one the counter held (never torn) and,
    // with both clocks running, not older than the age bound.
    function void count_read(bit [31:0] rdata);
      time request_start;
      time oldest;
      longint unsigned from_edge;
      count_reads++;
      if (!model.s_valid_q && rdata == 0) begin
        count_before_snapshot++;
        return;
      end
      report.checks++;
      if (rdata[31:24] != 0 || !counter_history.held_ever(64'(rdata))) begin
        count_torn++;
        report.error(
            $sformatf(
            "bus edge %0d: COUNT read 0x%0h, a value the counter never held", cvif.bus_edges, rdata
            ));
        return;
      end
      // The request cycle started one bus period before the edge that
      // sampled it; the age bound counts back from there.
      request_start = $time - 3 - 2 * time'(cvif.bus_half);
      oldest = request_start - time'(AGE_WD) * 2 * (time'(cvif.wd_half) + time'(cvif.wd_jitter)) -
          time'(AGE_BUS) * 2 * (time'(cvif.bus_half) + time'(cvif.bus_jitter));
      // The bound holds while both clocks run (not during a stop either).
      if (oldest <= last_disturbance || !cvif.wd_run || !cvif.bus_run) return;
      // The first watchdog edge kept at or after the oldest allowed time:
      // the value must have been held after it or after the edge before.
      from_edge = cvif.wd_edges + 1;
      for (int idx = wd_edge_time.size() - 1; idx >= 0; idx--) begin
        if (wd_edge_time[idx] < oldest) break;
        from_edge = cvif.wd_edges - (longint'(wd_edge_time.size()) - 1 - longint'(idx));
      end
      if (from_edge > 0) from_edge--;
      count_age_checked++;
      report.checks++;
      if (!counter_history.held_between(64'(rdata), from_edge, cvif.wd_edges)) begin
        count_aged++;
        report.error($sformatf(
                     "bus edge %0d: COUNT read 0x%0h is older than %0d watchdog plus %0d bus clocks",
                     cvif.bus_edges,
                     rdata,
                     AGE_WD,
                     AGE_BUS
                     ));
      end
    endfunction

    function void wd_check();
      bit bad;
      bit want_take;
      if (!started) return;
      wd_checks++;
      want_take = model.s_ack1 == model.s_wreq_q;
      bad = pvif.rst_req !== model.rst_req_q || pvif.cmd_valid !== model.c_valid_q ||
          pvif.snap_take !== want_take;
      report.checks += 3;
      if (bad) begin
        mismatch_reports++;
        report.error($sformatf(
                     "watchdog edge %0d (bus edge %0d, %s): rst_req_o %b cmd valid %b take %b; model %b %b %b (cnt %0d en %0b)",
                     cvif.wd_edges,
                     cvif.bus_edges,
                     test_name,
                     pvif.rst_req,
                     pvif.cmd_valid,
                     pvif.snap_take,
                     model.rst_req_q,
                     model.c_valid_q,
                     want_take,
                     model.cnt_q,
                     model.en_q
                     ));
      end
      // Crossing figures from the design's own handshake outputs.
      if (pvif.cmd_valid === 1'b1 && capture_ledger.launches.size() > 0) begin
        capture_ledger.arrive(cvif.wd_edges, $sformatf("(watchdog edge %0d)", cvif.wd_edges));
        if (model.c_cap_q.op == OP_KEY && model.c_cap_q.data[15:0] == SERVICE_KEY2 &&
            service_ledger.launches.size() > 0)
          service_ledger.arrive(cvif.wd_edges, $sformatf("(watchdog edge %0d)", cvif.wd_edges));
      end
      if (cvif.wd_run && cvif.bus_run) begin
        capture_ledger.check_overdue(cvif.wd_edges, $sformatf("(watchdog edge %0d)", cvif.wd_edges
                                     ));
      end
      // Violation response from the design's pin.
      if (viol_pending) begin
        int latency;
        latency = int'(cvif.wd_edges - viol_pending_edge) + 1;
        if (pvif.rst_req === 1'b1) begin
          viol_pending = 1'b0;
          viol_measured++;
          if (latency > worst_response) worst_response = latency;
        end else if (latency >= int'(RESPONSE_MAX)) begin
          viol_pending   = 1'b0;
          worst_response = latency + 1;
          report.error($sformatf(
                       "watchdog edge %0d: rst_req_o still low %0d clocks after the violation at edge %0d",
                       cvif.wd_edges,
                       latency,
                       viol_pending_edge
                       ));
        end
      end
    endfunction

    // ---------------------------------------------------------------------
    // Bus traffic
    // ---------------------------------------------------------------------
    static function reg_req_t rd(logic [11:0] addr);
      return cmn_tb_pkg::cmn_bus_driver::make_req(1'b0, addr);
    endfunction

    static function reg_req_t wr(logic [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      return cmn_tb_pkg::cmn_bus_driver::make_req(1'b1, addr, data, strb);
    endfunction

    // The driver's clocking block drives at the clocking event: after any
    // other wait (a reset, a clock stop, a watchdog edge) the next drive is
    // realigned with one bus edge first, and that cycle's response rule is
    // not judged.
    time last_cb_time = 0;

    task automatic realign();
      if ($time != last_cb_time) begin
        @(bvif.cb);
        drv.reset_seen();
        last_cb_time = $time;
      end
    endtask

    // One bus cycle: the request for the coming edge, the edge.
    task automatic tick(reg_req_t req = '0);
      reg_rsp_t rsp;
      realign();
      drv.check_rule = model.sys_streak >= 3;
      drv.drive_cycle(req, rsp);
      last_cb_time = $time;
    endtask

    task automatic idle(int unsigned cycles);
      repeat (cycles) tick();
    endtask

    // A request and its response (two cycles); returns the response.
    task automatic access (reg_req_t req, output reg_rsp_t rsp);
      reg_rsp_t ignored;
      realign();
      drv.check_rule = model.sys_streak >= 3;
      drv.drive_cycle(req, ignored);
      drv.check_rule = model.sys_streak >= 3;
      drv.drive_cycle('0, rsp);
      last_cb_time = $time;
    endtask

    // Waits for n new snapshots in the mirror (after a clock restart the
    // mirror still holds the snapshot from before the stop).
    task automatic fresh_snapshots(int unsigned count, int unsigned limit = 20000);
      longint unsigned target;
      int unsigned spent;
      target = model.arrivals + longint'(count);
      spent  = 0;
      while (model.arrivals < target && spent < limit) begin
        tick();
        spent++;
      end
      report.check(model.arrivals >= target, $sformatf(
                   "%s: no new snapshot within %0d bus cycles", test_name, limit));
    endtask

    task automatic write(logic [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      reg_rsp_t rsp;
      access (wr(addr, data, strb), rsp);
    endtask

    task automatic read(logic [11:0] addr, output bit [31:0] data);
      reg_rsp_t rsp;
      access (rd(addr), rsp);
      data = rsp.rdata;
    endtask

    // Waits for BUSY = 0 by reading STATE, as software does; gives up after
    // limit bus cycles (a stopped clock, a reset) and returns 0 then.
    task automatic wait_not_busy(output bit done, input int unsigned limit = 4000);
      bit [31:0] state;
      int unsigned spent;
      spent = 0;
      done  = 1'b0;
      while (spent < limit) begin
        read(REG_STATE, state);
        spent += 2;
        if (!state[STATE_BUSY] && model.sys_streak >= 3) begin
          done = 1'b1;
          return;
        end
      end
    endtask

    // Waits until the model's watchdog domain has stepped n times (or the
    // limit in bus cycles has passed).
    task automatic wait_wd_steps(int unsigned steps, int unsigned limit = 100000);
      longint unsigned target;
      int unsigned spent;
      target = model.wd_steps + longint'(steps);
      spent  = 0;
      while (model.wd_steps < target && spent < limit) begin
        tick();
        spent++;
      end
    endtask

    // Writes the second key so that it is judged when the counter shows
    // judge_value: just after a watchdog edge, with the counter at
    // judge_value + 3 (capture at the third edge after the write, judged
    // in the cycle after it). Returns 0 when the counter never got there.
    task automatic key2_at(int unsigned judge_value, output bit hit,
                           input int unsigned limit = 200000);
      int unsigned spent;
      longint unsigned steps;
      hit   = 1'b0;
      spent = 0;
      while (spent < limit) begin
        steps = model.wd_steps;
        while (model.wd_steps == steps && spent < limit) begin
          tick();
          spent++;
        end
        if (model.en_q && !model.rst_req_q && int'(model.cnt_q) == int'(judge_value) + 3) begin
          write(REG_KEY, 32'(SERVICE_KEY2));
          hit = 1'b1;
          return;
        end
        if (!model.en_q) return;
      end
    endtask

    // ---------------------------------------------------------------------
    // Resets and clock stops
    // ---------------------------------------------------------------------
    task automatic power_on_reset();
      clk.both_reset($urandom_range(2, 5));
    endtask

    // Waits for the first snapshot after a power-on reset.
    task automatic wait_snapshot();
      bit [31:0] state;
      int unsigned spent;
      spent = 0;
      do begin
        read(REG_STATE, state);
        spent++;
      end while (!(state[STATE_SNAP_VALID] && !state[STATE_BUSY] && model.sys_streak >= 3) &&
                 spent < 2000);
      report.check(spent < 2000, "no snapshot within 4,000 bus cycles of a power-on reset");
    endtask

    // Configuration of an epoch, then enable (when en is set).
    task automatic configure(bit en);
      bit done;
      plan.clkmon_floor = 4 * int'(clk.wd_period_in_bus() + 1.0) + 8;
      plan.first_epoch  = epochs == 0;
      if (plan.randomize() == 0) report.error("the configuration plan could not be randomized");
      wait_snapshot();
      write(REG_RELOAD, 32'(plan.reload));
      wait_not_busy(done);
      write(REG_WINDOW, 32'(plan.window));
      wait_not_busy(done);
      write(REG_WARN, 32'(plan.warn));
      wait_not_busy(done);
      write(REG_RESP, 32'(plan.resp));
      wait_not_busy(done);
      write(REG_CLKMON, 32'(plan.clkmon));
      write(REG_IRQ_EN, 32'(plan.irq_en));
      if (en) begin
        write(REG_CTRL, 32'h1);
        wait_not_busy(done);
      end
      epochs++;
    endtask

    // The upset of one bit of the second counter copy (the bench module
    // forces the flop; the model flips the same bit in the same cycle).
    task automatic plant_upset();
      int unsigned bit_idx;
      bit_idx = $urandom_range(0, 23);
      @(posedge cvif.wd_clk);
      #3;
      if (!model.wd_running()) return;
      pvif.upset_bit = bit_idx;
      pvif.upset_req = 1'b1;
      model.upset_cnt_inv(bit_idx);
      upsets++;
      #2;
      pvif.upset_req = 1'b0;
    endtask

    // ---------------------------------------------------------------------
    // Software operations of the random test
    // ---------------------------------------------------------------------
    function bit [3:0] pick_strobe();
      case ($urandom_range(
          0, 9
      ))
        0: return 4'h0;
        1: return 4'($urandom());
        default: return 4'hF;
      endcase
    endfunction

    function logic [11:0] pick_addr();
      return 12'($urandom_range(0, 12) * 4);
    endfunction

    // A service of a random kind: in the window, early, at W, at W + 1, at
    // zero (expiry), first key alone, or a bad sequence.
    task automatic service_op();
      bit done;
      bit hit;
      int unsigned kind;
      int unsigned top;
      kind = $urandom_range(0, 11);
      case (kind)
        0, 1, 2, 3, 4: begin
          // In the window, at a random point inside it.
          write(REG_KEY, 32'(SERVICE_KEY1));
          wait_not_busy(done);
          top = (int'(model.window_q) < int'(model.cnt_q) - 4) ? int'(model.window_q) :
              int'(model.cnt_q) - 4;
          if (top >= 1) key2_at($urandom_range(1, top), hit, 20000);
          else write(REG_KEY, 32'(SERVICE_KEY2));
        end
        5: begin
          // Early: at once after the first key.
          write(REG_KEY, 32'(SERVICE_KEY1));
          wait_not_busy(done);
          write(REG_KEY, 32'(SERVICE_KEY2));
        end
        6: begin
          write(REG_KEY, 32'(SERVICE_KEY1));
          wait_not_busy(done);
          key2_at(int'(model.window_q), hit, 20000);
        end
        7: begin
          write(REG_KEY, 32'(SERVICE_KEY1));
          wait_not_busy(done);
          key2_at(int'(model.window_q) + 1, hit, 20000);
        end
        8: begin
          write(REG_KEY, 32'(SERVICE_KEY1));
          wait_not_busy(done);
          key2_at(0, hit, 20000);
        end
        9: begin
          // First key alone: the expiry follows.
          write(REG_KEY, 32'(SERVICE_KEY1));
          wait_not_busy(done);
        end
        10: begin
          // Wrong order or a repeated first key.
          if ($urandom_range(0, 1) == 0) write(REG_KEY, 32'(SERVICE_KEY2));
          else begin
            write(REG_KEY, 32'(SERVICE_KEY1));
            wait_not_busy(done);
            write(REG_KEY, 32'(SERVICE_KEY1));
          end
        end
        default: begin
          // A wrong value: one bit off a key, or any value (any strobes).
          bit [31:0] value;
          case ($urandom_range(
              0, 2
          ))
            0: value = 32'(SERVICE_KEY1) ^ (32'd1 << $urandom_range(0, 15));
            1: value = 32'(SERVICE_KEY2) ^ (32'd1 << $urandom_range(0, 15));
            default: value = $urandom();
          endcase
          write(REG_KEY, value, pick_strobe());
        end
      endcase
      wait_not_busy(done);
    endtask

    // Lock attempts and other configuration writes (errors while locked).
    task automatic config_op();
      logic [11:0] addr;
      bit done;
      case ($urandom_range(
          0, 5
      ))
        0: addr = REG_CTRL;
        1: addr = REG_RELOAD;
        2: addr = REG_WINDOW;
        3: addr = REG_WARN;
        4: addr = REG_RESP;
        default: addr = REG_CLKMON;
      endcase
      if (model.locked()) lock_attempts++;
      if (addr == REG_CTRL) write(addr, $urandom_range(0, 1), pick_strobe());
      else if (addr == REG_CLKMON) write(addr, 32'(plan.clkmon), pick_strobe());
      else write(addr, $urandom_range(0, 600), pick_strobe());
      wait_not_busy(done);
    endtask

    task automatic misc_op();
      bit [31:0] data;
      case ($urandom_range(
          0, 9
      ))
        0: begin
          // A keyed or badly keyed cause clear.
          if ($urandom_range(0, 2) != 0) write(REG_CAUSE, 32'(CAUSE_CLEAR_KEY));
          else write(REG_CAUSE, $urandom(), pick_strobe());
          cause_clears++;
        end
        1: write(REG_STATUS, $urandom(), pick_strobe());
        2: write(REG_IRQ_EN, $urandom(), pick_strobe());
        3: begin
          // A bad access: unmapped, or a write to a read-only register.
          bad_accesses++;
          case ($urandom_range(
              0, 3
          ))
            0: read(12'($urandom_range(13, 1023) * 4), data);
            1: write(12'($urandom_range(13, 1023) * 4), $urandom(), pick_strobe());
            2:
            write(($urandom_range(0, 1) == 1) ? REG_COUNT : REG_STATE, $urandom(), pick_strobe());
            default: write(REG_ID, $urandom(), pick_strobe());
          endcase
        end
        4: begin
          // A write to a watchdog-domain register while busy.
          write(REG_KEY, 32'(SERVICE_KEY1));
          if (model.busy()) busy_writes++;
          write(REG_KEY, 32'(SERVICE_KEY1));
        end
        5: begin
          // Any access, byte addresses with bits 1:0 set included.
          reg_req_t req;
          req = ($urandom_range(0, 1) == 1) ? rd(pick_addr() | 12'($urandom_range(0, 3))) :
              wr(pick_addr() | 12'($urandom_range(0, 3)), $urandom(), pick_strobe());
          if (req.write && req.addr[11:2] == REG_KEY[11:2]) req.wdata = 32'(SERVICE_KEY1);
          tick(req);
        end
        default: begin
          // Reads of the counter while it runs, back to back.
          repeat ($urandom_range(1, 20)) tick(rd(REG_COUNT));
        end
      endcase
    endtask

    // ---------------------------------------------------------------------
    // Disturbances of the random test, in their own process
    // ---------------------------------------------------------------------
    task automatic disturb();
      int unsigned planned[$];
      // Every kind once, in random order, then kinds at random.
      for (int unsigned kind = 0; kind < 10; kind++) planned.push_back(kind);
      planned.shuffle();
      forever begin
        int unsigned kind;
        repeat ($urandom_range(2000, 20000)) @(posedge cvif.ref_clk or posedge cvif.bus_clk);
        if (planned.size() > 0) kind = planned.pop_front();
        else kind = $urandom_range(0, 9);
        case (kind)
          0, 1, 2: covers.disturbed(int'(kind));
          3: covers.disturbed(2);
          4, 5, 6: covers.disturbed(int'(kind) - 1);
          8, 9: covers.disturbed(6);
          default: ;
        endcase
        last_disturbance = $time;
        case (kind)
          0: begin
            // Watchdog clock stopped for about 0.5 to 3 monitor limits.
            clk.stop_wd_for(time'($urandom_range(1, 6
                            )) * (time'(model.clkmon_q) + 1) * time'(cvif.bus_half));
          end
          1: begin
            // Bus clock stopped for up to twice the bus-clock timeout.
            clk.stop_bus_for(time'($urandom_range(4, 2 * int'(TB_CFG.bclk_timeout) + 20
                             )) * 2 * time'(cvif.wd_half));
          end
          2, 3: clk.bus_reset($urandom_range(1, 8));
          4: begin
            // A system reset during a reset-request pulse.
            int unsigned spent;
            spent = 0;
            while (!model.rst_req_q && spent < 20000) begin
              @(posedge cvif.wd_clk or posedge cvif.ref_clk);
              spent++;
            end
            if (model.rst_req_q) sys_resets_in_pulse++;
            clk.bus_reset($urandom_range(1, 8));
          end
          5: begin
            // Power-on reset alone (the system reset pin stays high).
            clk.wd_reset($urandom_range(2, 5));
          end
          6: power_on_reset();
          7: ;  // (upsets have their own process, upset_plan)
          default: begin
            // A new ratio of the clocks (phase and drift change with it); the
            // generator finishes the half period under way at the old one,
            // so the age bound of COUNT restarts two edges later.
            if (!ratio_hold) clk.random_ratio();
            covers.ratio(clk.ratio);
            repeat (2) @(posedge cvif.wd_clk);
          end
        endcase
        last_disturbance = $time;
      end
    endtask

    bit upsets_on;

    // +upsets: an upset of the second counter copy every few hundred to few
    // thousand watchdog clocks.
    task automatic upset_plan();
      if (!upsets_on) return;
      forever begin
        repeat ($urandom_range(300, 3000)) @(posedge cvif.wd_clk or posedge cvif.ref_clk);
        plant_upset();
      end
    endtask

    // The reset controller: rst_req_o drives the system reset (Interfaces).
    task automatic reset_control();
      forever begin
        @(posedge pvif.rst_req);
        if (reset_controller) begin
          wdog_tb_clk_pkg::to_grid(2);
          pvif.ctrl_rst_n  = 1'b0;
          last_disturbance = $time;
          @(negedge pvif.rst_req);
          // Released after 1 to 6 bus edges (with the bus clock stopped, once
          // it runs again: a pulse between two edges is not the controller's).
          repeat ($urandom_range(1, 6)) @(posedge cvif.bus_clk);
          wdog_tb_clk_pkg::to_grid(2);
          pvif.ctrl_rst_n = 1'b1;
        end
      end
    endtask

    // ---------------------------------------------------------------------
    // The random test
    // ---------------------------------------------------------------------
    task automatic random_test(longint unsigned bus_cycles);
      longint unsigned por_seen;
      upsets_on = $test$plusargs("upsets");
      reset_controller = $test$plusargs("reset_controller");
      fork
        disturb();
        reset_control();
        upset_plan();
      join_none
      configure(1'b1);
      por_seen = model.por_count;
      while (cvif.bus_edges < bus_cycles) begin
        if (model.por_count != por_seen) begin
          // A power-on reset: everything is back to CFG values, unlocked.
          por_seen = model.por_count;
          configure($urandom_range(0, 9) != 0);
          por_seen = model.por_count;
        end
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3: service_op();
          4: config_op();
          5, 6: misc_op();
          7: repeat ($urandom_range(1, 40)) tick(rd(REG_COUNT));
          8: idle($urandom_range(1, 200));
          default: begin
            // Reads of every mapped register.
            repeat ($urandom_range(1, 8)) tick(rd(pick_addr()));
          end
        endcase
      end
      disable fork;
      cvif.bus_run = 1'b1;
      cvif.wd_run  = 1'b1;
    endtask

    // ---------------------------------------------------------------------
    // Directed corners (Verification, Directed corners): each from a
    // power-on reset; the model judges every cycle, and each corner's
    // expected outcome is checked by name as well.
    // ---------------------------------------------------------------------
    task automatic setup(bit [23:0] reload, bit [23:0] window, bit [23:0] warn, bit [15:0] resp,
                         bit [15:0] clkmon = 16'd256, bit [2:0] irq_en = 3'b111);
      bit done;
      power_on_reset();
      wait_snapshot();
      write(REG_RELOAD, 32'(reload));
      wait_not_busy(done);
      write(REG_WINDOW, 32'(window));
      wait_not_busy(done);
      write(REG_WARN, 32'(warn));
      wait_not_busy(done);
      write(REG_RESP, 32'(resp));
      wait_not_busy(done);
      write(REG_CLKMON, 32'(clkmon));
      write(REG_IRQ_EN, 32'(irq_en));
      write(REG_CTRL, 32'h1);
      wait_not_busy(done);
      report.check(done && model.en_q, $sformatf("%s: the watchdog did not enable", test_name));
    endtask

    task automatic expect_cause(bit [4:0] want, string what);
      bit [31:0] cause;
      bit done;
      wait_not_busy(done);
      idle(4 * int'(clk.wd_period_in_bus()) + 20);
      read(REG_CAUSE, cause);
      report.check(cause[4:0] == want, $sformatf(
                   "%s: %s: CAUSE 0x%02h, expected 0x%02h", test_name, what, cause[4:0], want));
    endtask

    task automatic clear_cause();
      bit done;
      write(REG_CAUSE, 32'(CAUSE_CLEAR_KEY));
      wait_not_busy(done);
    endtask

    // Service judged when the counter shows W: valid, counter reloaded.
    task automatic test_svc_at_window();
      bit hit;
      bit done;
      longint unsigned count_before;
      for (int attempt = 0; attempt < 4; attempt++) begin
        setup(24'd120, 24'($urandom_range(30, 60)), 24'd0, 16'd16);
        write(REG_KEY, 32'(SERVICE_KEY1));
        wait_not_busy(done);
        count_before = services_at_window;
        key2_at(int'(model.window_q), hit);
        wait_wd_steps(6);
        if (services_at_window > count_before) break;
      end
      report.check(services_at_window > 0, "svc_at_window: no service was judged at W");
      // The reload shows in COUNT (compared with the model), and no
      // expiry follows within W + 10 clocks (the pin compared every edge).
      begin
        bit [31:0] value;
        idle(4 * int'(clk.wd_period_in_bus()) + 20);
        read(REG_COUNT, value);
        report.check(value > 32'(model.window_q), $sformatf(
                     "svc_at_window: COUNT 0x%0h after the service, not reloaded above W", value));
        wait_wd_steps(int'(model.window_q) + 10);
        read(REG_COUNT, value);
      end
      expect_cause(5'b0, "service at W");
    endtask

    // Service judged at W + 1: early.
    task automatic test_svc_above_window();
      bit hit;
      bit done;
      for (int attempt = 0; attempt < 4 && earlies_above_window == 0; attempt++) begin
        setup(24'd120, 24'($urandom_range(30, 60)), 24'd0, 16'd16);
        write(REG_KEY, 32'(SERVICE_KEY1));
        wait_not_busy(done);
        key2_at(int'(model.window_q) + 1, hit);
        wait_wd_steps(6);
      end
      report.check(earlies_above_window > 0, "svc_above_window: no second key judged at W + 1");
      expect_cause(5'b00010, "service at W + 1");
    endtask

    // Service judged in the cycle the counter shows 0: the expiry only.
    task automatic test_svc_at_zero();
      bit hit;
      bit done;
      for (int attempt = 0; attempt < 4 && k2_at_zero == 0; attempt++) begin
        setup(24'd100, 24'd60, 24'd0, 16'd20);
        write(REG_KEY, 32'(SERVICE_KEY1));
        wait_not_busy(done);
        key2_at(0, hit);
        wait_wd_steps(6);
      end
      report.check(k2_at_zero > 0, "svc_at_zero: no second key judged at 0");
      expect_cause(5'b00001, "second key at 0");
    endtask

    // First key alone, then the expiry; KEY_FIRST cleared by it.
    task automatic test_first_key_expiry();
      bit done;
      bit [31:0] state;
      longint unsigned expiries_before;
      setup(24'd60, 24'd60, 24'd0, 16'd16);
      write(REG_KEY, 32'(SERVICE_KEY1));
      wait_not_busy(done);
      read(REG_STATE, state);
      report.check(state[STATE_KEY_FIRST],
                   "first_key_expiry: KEY_FIRST not set after the first key");
      expiries_before = model.expiries;
      wait_wd_steps(80);
      report.check(model.expiries > expiries_before, "first_key_expiry: no expiry");
      read(REG_STATE, state);
      idle(4 * int'(clk.wd_period_in_bus()) + 20);
      read(REG_STATE, state);
      report.check(!state[STATE_KEY_FIRST],
                   "first_key_expiry: KEY_FIRST still set after the expiry");
      expect_cause(5'b00001, "first key alone");
    endtask

    // Repeated first key, second key first, a wrong value: BADKEY each.
    task automatic test_bad_keys();
      bit done;
      for (int kind = 0; kind < 3; kind++) begin
        setup(24'd400, 24'd400, 24'd0, 16'd16);
        case (kind)
          0: begin
            write(REG_KEY, 32'(SERVICE_KEY1));
            wait_not_busy(done);
            write(REG_KEY, 32'(SERVICE_KEY1));
          end
          1: write(REG_KEY, 32'(SERVICE_KEY2));
          default: write(REG_KEY, 32'h0000_1234);
        endcase
        expect_cause(5'b00100, $sformatf("bad key sequence %0d", kind));
      end
    endtask

    // A system reset during a reset-request pulse: the cause survives, the
    // pulse keeps its length, still enabled and locked.
    task automatic test_sysrst_in_pulse();
      bit [31:0] value;
      int unsigned spent;
      int unsigned pulse_cycles;
      setup(24'd40, 24'd40, 24'd0, 16'd30);
      spent = 0;
      while (!model.rst_req_q && spent < 100000) begin
        tick();
        spent++;
      end
      report.check(model.rst_req_q, "sysrst_in_pulse: no reset request");
      while (pvif.rst_req !== 1'b1) tick();
      // The pulse's length counted from the pin while a system reset comes
      // and goes inside it: L = 30 cycles, the first one is this one.
      pulse_cycles = 1;
      fork
        begin
          forever begin
            @(posedge cvif.wd_clk);
            #3;
            if (pvif.rst_req !== 1'b1) break;
            pulse_cycles++;
          end
        end
        begin
          idle($urandom_range(1, 40));
          sys_resets_in_pulse++;
          clk.bus_reset(6);
        end
      join
      report.check(pulse_cycles == 30, $sformatf(
                   "sysrst_in_pulse: the pulse lasted %0d watchdog clocks, RESP is 30", pulse_cycles
                   ));
      wait_snapshot();
      read(REG_CAUSE, value);
      report.check(value[CAUSE_EXPIRE], "sysrst_in_pulse: CAUSE.EXPIRE lost by the system reset");
      read(REG_STATE, value);
      report.check(value[STATE_EN], "sysrst_in_pulse: not enabled after the system reset");
      write(REG_RELOAD, 32'd99);
      read(REG_RELOAD, value);
      report.check(value == 32'd40, "sysrst_in_pulse: RELOAD changed while locked");
    endtask

    // A power-on reset while locked: back to CFG values, unlocked.
    task automatic test_por_locked();
      bit [31:0] value;
      bit done;
      setup(24'd300, 24'd200, 24'd20, 16'd40);
      write(REG_KEY, 32'h0000_0BAD);
      wait_not_busy(done);
      power_on_reset();
      wait_snapshot();
      read(REG_STATE, value);
      report.check(!value[STATE_EN], "por_locked: still enabled after the power-on reset");
      read(REG_RELOAD, value);
      report.check(value == 32'(TB_CFG.reload_reset),
                   "por_locked: RELOAD not back to its reset value");
      read(REG_WINDOW, value);
      report.check(value == 32'(TB_CFG.window_reset),
                   "por_locked: WINDOW not back to its reset value");
      read(REG_WARN, value);
      report.check(value == 32'(TB_CFG.warn_reset), "por_locked: WARN not back to its reset value");
      read(REG_RESP, value);
      report.check(value == 32'(TB_CFG.resp_len_reset),
                   "por_locked: RESP not back to its reset value");
      read(REG_CAUSE, value);
      report.check(value == 0, "por_locked: CAUSE not cleared by the power-on reset");
      read(REG_COUNT, value);
      report.check(value == 32'(TB_CFG.reload_reset), "por_locked: COUNT not at RELOAD");
      write(REG_RELOAD, 32'd77);
      wait_not_busy(done);
      read(REG_RELOAD, value);
      report.check(value == 32'd77, "por_locked: RELOAD not writable after the power-on reset");
    endtask

    // The watchdog clock stops while enabled: WCLK_STOP and STATUS.WCLK
    // after M bus clocks from the last arrival, and irq.
    task automatic test_wclk_stop();
      bit [31:0] value;
      setup(24'd400, 24'd400, 24'd0, 16'd16, 16'd120, 3'b100);
      fork
        clk.stop_wd_for(time'(400) * 2 * time'(cvif.bus_half));
      join_none
      idle(200);
      read(REG_STATE, value);
      report.check(value[STATE_WCLK_STOP],
                   "wclk_stop: WCLK_STOP not set with the watchdog clock stopped");
      read(REG_STATUS, value);
      report.check(value[ST_WCLK], "wclk_stop: STATUS.WCLK not set");
      report.check(pvif.irq === 1'b1, "wclk_stop: irq_o not set");
      idle(300);
      write(REG_STATUS, 32'h4);
      idle(20);
      read(REG_STATE, value);
      report.check(!value[STATE_WCLK_STOP],
                   "wclk_stop: WCLK_STOP still set after the clock restarted");
    endtask

    // The bus clock stops while enabled: BCLK after the timeout, then
    // expiries every R + 1 + L watchdog clocks.
    task automatic test_bclk_stop();
      bit [31:0] value;
      longint unsigned bclks_before;
      longint unsigned expiries_before;
      int unsigned period;
      int stop_periods;
      setup(24'd30, 24'd30, 24'd0, 16'd16);
      bclks_before = model.bclks;
      expiries_before = model.expiries;
      period = 30 + 1 + 16;
      last_disturbance = $time;
      stop_periods = int'(TB_CFG.bclk_timeout) + 3 * int'(period) + 10;
      clk.stop_bus_for(time'(stop_periods) * 2 * time'(cvif.wd_half));
      last_disturbance = $time;
      fresh_snapshots(2);
      report.check(model.bclks == bclks_before + 1, $sformatf(
                   "bclk_stop: %0d BCLK violations with the bus clock stopped, expected 1",
                   model.bclks - bclks_before
                   ));
      report.check(model.expiries >= expiries_before + 2, $sformatf(
                   "bclk_stop: %0d expiries with the bus clock stopped, expected 2 or more",
                   model.expiries - expiries_before
                   ));
      wait_snapshot();
      read(REG_CAUSE, value);
      report.check(value[CAUSE_BCLK] && value[CAUSE_EXPIRE], $sformatf(
                   "bclk_stop: CAUSE 0x%02h, BCLK and EXPIRE expected", value[4:0]));
    endtask

    // A configuration write while locked, and any watchdog-domain write
    // while busy: bus error, nothing changes.
    task automatic test_locked_write();
      bit [31:0] value;
      reg_rsp_t rsp;
      logic [11:0] lock_regs[6];
      lock_regs = '{REG_CTRL, REG_RELOAD, REG_WINDOW, REG_WARN, REG_RESP, REG_CLKMON};
      setup(24'd300, 24'd300, 24'd0, 16'd16, 16'd200);
      foreach (lock_regs[idx]) begin
        access (wr(lock_regs[idx], (idx == 0) ? 32'h0 : 32'd55), rsp);
        report.check(rsp.error === 1'b1, $sformatf(
                     "locked_write: write to 0x%03h while locked without error", lock_regs[idx]));
        lock_attempts++;
      end
      read(REG_RELOAD, value);
      report.check(value == 32'd300, "locked_write: RELOAD changed while locked");
      read(REG_CLKMON, value);
      report.check(value == 32'd200, "locked_write: CLKMON changed while locked");
      // Busy: a first key, then at once every watchdog-domain register and
      // CLKMON (lockable: it waits for BUSY as well, Bus errors 3).
      begin
        logic [11:0] wd_regs[8];
        wd_regs = '{
            REG_CTRL,
            REG_RELOAD,
            REG_WINDOW,
            REG_WARN,
            REG_RESP,
            REG_KEY,
            REG_CAUSE,
            REG_CLKMON
        };
        power_on_reset();
        wait_snapshot();
        foreach (wd_regs[idx]) begin
          tick(wr(REG_IRQ_EN, 32'h0));
          access (wr(REG_KEY, 32'(SERVICE_KEY1)), rsp);
          access (wr(wd_regs[idx], (wd_regs[idx] == REG_CAUSE) ? 32'(CAUSE_CLEAR_KEY) : 32'd9),
                  rsp);
          report.check(rsp.error === 1'b1, $sformatf(
                       "locked_write: write to 0x%03h while busy without error", wd_regs[idx]));
          busy_writes++;
          idle(60 * int'(clk.wd_period_in_bus()));
        end
        read(REG_RELOAD, value);
        report.check(value == 32'(TB_CFG.reload_reset),
                     "locked_write: RELOAD changed by a write while busy");
        read(REG_CLKMON, value);
        report.check(value == 32'(TB_CFG.clkmon_reset),
                     "locked_write: CLKMON changed by a write while busy");
      end
    endtask

    // RESP written below the floor reads CFG.resp_len_min.
    task automatic test_resp_floor();
      bit [31:0] value;
      bit done;
      power_on_reset();
      wait_snapshot();
      write(REG_RESP, 32'd3);
      wait_not_busy(done);
      read(REG_RESP, value);
      report.check(
          value == 32'(TB_CFG.resp_len_min), $sformatf(
          "resp_floor: RESP reads %0d after writing 3, expected %0d", value, TB_CFG.resp_len_min));
    endtask

    // Every bad bus access: unmapped (reads and writes, every strobe),
    // writes to read-only registers (with and without strobes), a locked
    // write, a busy write, a bad key (error, sent, BADKEY), a bad cause key
    // (error, nothing sent), and strobe-less writes (no error).
    task automatic test_bad_bus();
      logic [11:0] ro_regs[3];
      reg_rsp_t rsp;
      bit [31:0] value;
      bit done;
      setup(24'd400, 24'd400, 24'd0, 16'd16);
      for (int addr = 'h034; addr < 4096; addr += 4 * $urandom_range(1, 40)) begin
        access (rd(12'(addr)), rsp);
        report.check(rsp.error === 1'b1 && rsp.rdata === '0, $sformatf(
                     "bad_bus: read of unmapped 0x%03h without error", addr));
        access (wr(12'(addr), $urandom(), 4'($urandom())), rsp);
        report.check(rsp.error === 1'b1, $sformatf(
                     "bad_bus: write to unmapped 0x%03h without error", addr));
        bad_accesses += 2;
      end
      access (rd(12'hFFC), rsp);
      report.check(rsp.error === 1'b1, "bad_bus: read of 0xFFC without error");
      ro_regs = '{REG_ID, REG_COUNT, REG_STATE};
      foreach (ro_regs[idx]) begin
        access (wr(ro_regs[idx], $urandom(), 4'h0), rsp);
        report.check(rsp.error === 1'b1, $sformatf(
                     "bad_bus: strobe-less write to read-only 0x%03h without error", ro_regs[idx]));
        access (wr(ro_regs[idx], $urandom(), 4'hF), rsp);
        report.check(rsp.error === 1'b1, $sformatf(
                     "bad_bus: write to read-only 0x%03h without error", ro_regs[idx]));
        bad_accesses += 2;
      end
      access (wr(REG_RELOAD, 32'd5), rsp);
      report.check(rsp.error === 1'b1, "bad_bus: write to RELOAD while locked without error");
      access (wr(REG_CAUSE, 32'h0000_1234), rsp);
      report.check(rsp.error === 1'b1, "bad_bus: bad cause key without error");
      read(REG_STATE, value);
      report.check(!value[STATE_BUSY], "bad_bus: a bad cause key was sent");
      access (wr(REG_STATUS, 32'h7, 4'h0), rsp);
      report.check(rsp.error === 1'b0, "bad_bus: strobe-less STATUS write answered an error");
      access (wr(REG_KEY, 32'(SERVICE_KEY1), 4'h0), rsp);
      report.check(rsp.error === 1'b0, "bad_bus: strobe-less KEY write answered an error");
      read(REG_STATE, value);
      report.check(!value[STATE_BUSY], "bad_bus: a strobe-less KEY write was sent");
      access (wr(REG_KEY, 32'h0000_BEEF), rsp);
      report.check(rsp.error === 1'b1, "bad_bus: bad key without error");
      expect_cause(5'b00100, "bad key written");
      access (wr(REG_KEY, 32'(SERVICE_KEY2), 4'b0010), rsp);
      report.check(rsp.error === 1'b1, "bad_bus: a key with byte 0 unstrobed without error");
      wait_not_busy(done);
      bad_accesses += 6;
    endtask

    // Bus cycles 0, 1, ... with reqs[c] as cycle c's request; the system reset
    // pin falls inside cycle assert_at and rises inside cycle release_at (-1:
    // no change), at a random point between the edges. rsps[c] is the
    // response sampled at the end of cycle c (the answer to cycle c - 1).
    task automatic reset_cycles(input reg_req_t reqs[$], input int assert_at, input int release_at,
                                output reg_rsp_t rsps[$]);
      rsps.delete();
      realign();
      foreach (reqs[cycle]) begin
        reg_rsp_t rsp;
        if (cycle == assert_at) begin
          clk.bus_resets++;
          fork
            begin
              clk.into_bus_cycle();
              cvif.bus_rst_n = 1'b0;
            end
          join_none
        end
        if (cycle == release_at) begin
          fork
            begin
              clk.into_bus_cycle();
              cvif.bus_rst_n = 1'b1;
            end
          join_none
        end
        drv.check_rule = model.sys_streak >= 3;
        drv.drive_cycle(reqs[cycle], rsp);
        rsps.push_back(rsp);
      end
      last_cb_time = $time;
      last_disturbance = $time;
    endtask

    // One request in cycle at of a system reset that falls in cycle 0 and
    // rises in cycle low_cycles; returns the response due at the end of
    // cycle at + 1.
    task automatic request_in_reset(reg_req_t req, int at, int low_cycles, output reg_rsp_t rsp);
      reg_req_t reqs[$];
      reg_rsp_t rsps[$];
      for (int cycle = 0; cycle < low_cycles + 8; cycle++) begin
        reqs.push_back((cycle == at) ? req : reg_req_t'('0));
      end
      reset_cycles(reqs, 0, low_cycles, rsps);
      rsp = rsps[at+1];
    endtask

    // A request in the first, second or third bus cycle of a system reset
    // (Architecture, Resets; Registers): the registers are in reset and give
    // no response; the first two cycles still send a command that passes the
    // checks, the third sends nothing.
    task automatic test_sysrst_first_cycles();
      reg_rsp_t rsp;
      bit [31:0] old_value;
      bit [31:0] value;
      bit done;
      power_on_reset();
      wait_snapshot();
      // RELOAD while disabled, in cycle 1, 2 and 3 of a system reset.
      for (int at = 0; at < 3; at++) begin
        wait_not_busy(done);
        read(REG_RELOAD, old_value);
        request_in_reset(wr(REG_RELOAD, 32'(24'd700 + 24'(at))), at, $urandom_range(at + 1, 8),
                         rsp);
        report.check(
            rsp.valid === 1'b0, $sformatf(
            "sysrst_first_cycles: a response to a write in cycle %0d of a system reset", at + 1));
        wait_not_busy(done);
        report.check(done, "sysrst_first_cycles: BUSY stayed high after the system reset");
        read(REG_RELOAD, value);
        if (at < 2)
          report.check(value == 32'd700 + 32'(at), $sformatf(
                       "sysrst_first_cycles: RELOAD 0x%0h, a write in cycle %0d of a system reset not sent",
                       value,
                       at + 1
                       ));
        else
          report.check(value == old_value, $sformatf(
                       "sysrst_first_cycles: RELOAD 0x%0h, a write in cycle 3 of a system reset was sent",
                       value
                       ));
      end
      // Keys while enabled: a first key in cycle 2 is sent (KEY_FIRST), one
      // in cycle 3 is not (no repeated first key), one in cycle 1 is sent and
      // judged a repeated first key (BADKEY).
      setup(24'd3000, 24'd3000, 24'd0, 16'd16);
      request_in_reset(wr(REG_KEY, 32'(SERVICE_KEY1)), 1, $urandom_range(2, 8), rsp);
      wait_not_busy(done);
      read(REG_STATE, value);
      report.check(value[STATE_KEY_FIRST],
                   "sysrst_first_cycles: a first key in cycle 2 of a system reset not sent");
      request_in_reset(wr(REG_KEY, 32'(SERVICE_KEY1)), 2, $urandom_range(3, 8), rsp);
      wait_not_busy(done);
      read(REG_STATE, value);
      report.check(value[STATE_KEY_FIRST] && !value[STATE_RST_REQ],
                   "sysrst_first_cycles: after a first key in cycle 3 of a system reset, KEY_FIRST is not held from cycle 2 (or a reset request rose)");
      expect_cause(5'b00000, "first key in cycle 3 of a system reset");
      request_in_reset(wr(REG_KEY, 32'(SERVICE_KEY1)), 0, $urandom_range(1, 8), rsp);
      expect_cause(5'b00100, "repeated first key in cycle 1 of a system reset");
      read(REG_STATE, value);
      report.check(!value[STATE_KEY_FIRST],
                   "sysrst_first_cycles: KEY_FIRST still set after the repeated first key");
    endtask

    // Reads of STATE and writes in the first cycles after the bus registers
    // leave a system reset (two bus edges after the pin rises): BUSY is 1 in
    // the first two cycles (a watchdog-domain write answers an error and is
    // not sent), 0 from the third with no command in flight.
    task automatic test_sysrst_release_busy();
      reg_req_t reqs[$];
      reg_rsp_t rsps[$];
      reg_rsp_t rsp;
      bit [31:0] old_value;
      bit [31:0] value;
      bit done;
      reg_req_t write_req;
      int low;
      power_on_reset();
      wait_snapshot();
      for (int round = 0; round < 3; round++) begin
        wait_not_busy(done);
        low = $urandom_range(1, 8);
        // STATE read in every cycle from the pin's rise: cycles low and
        // low + 1 in reset, low + 2 and low + 3 the first two after it.
        reqs.delete();
        for (int cycle = 0; cycle < low + 7; cycle++) begin
          reqs.push_back((cycle >= low) ? rd(REG_STATE) : reg_req_t'('0));
        end
        reset_cycles(reqs, 0, low, rsps);
        for (int after = 0; after < 6; after++) begin
          rsp = rsps[low+after+1];
          if (after < 2) begin
            report.check(rsp.valid === 1'b0, $sformatf(
                         "sysrst_release_busy: a response to a read %0d cycles after the reset pin rose",
                         after
                         ));
          end else begin
            report.check(rsp.valid === 1'b1 && rsp.error === 1'b0 && rsp.rdata[STATE_SNAP_VALID],
                         $sformatf(
                         "sysrst_release_busy: STATE read in cycle %0d after the release: no valid response",
                         after - 1
                         ));
            report.check(rsp.rdata[STATE_BUSY] === (after < 4), $sformatf(
                         "sysrst_release_busy: STATE.BUSY %b in cycle %0d after the release, expected %b",
                         rsp.rdata[STATE_BUSY],
                         after - 1,
                         after < 4
                         ));
          end
        end
      end
      // RELOAD while disabled in cycle 1, 2 and 3 after the release: an error
      // and nothing sent in the first two, taken in the third.
      for (int after = 0; after < 3; after++) begin
        wait_not_busy(done);
        read(REG_RELOAD, old_value);
        low = $urandom_range(1, 8);
        write_req = wr(REG_RELOAD, 32'(24'd800 + 24'(after)));
        reqs.delete();
        for (int cycle = 0; cycle < low + 8; cycle++) begin
          reqs.push_back((cycle == low + 2 + after) ? write_req : reg_req_t'('0));
        end
        reset_cycles(reqs, 0, low, rsps);
        rsp = rsps[low+3+after];
        report.check(rsp.valid === 1'b1 && rsp.error === (after < 2), $sformatf(
                     "sysrst_release_busy: RELOAD write in cycle %0d after the release answered %b/%b, expected valid, error %b",
                     after + 1,
                     rsp.valid,
                     rsp.error,
                     after < 2
                     ));
        if (after < 2) busy_writes++;
        wait_not_busy(done);
        read(REG_RELOAD, value);
        report.check(value == ((after < 2) ? old_value : 32'd800 + 32'(after)), $sformatf(
                     "sysrst_release_busy: RELOAD 0x%0h after a write in cycle %0d after the release",
                     value,
                     after + 1
                     ));
      end
      // Enabled: a first key in the first cycle after the release is an
      // error and not sent; one in the third is taken.
      setup(24'd3000, 24'd3000, 24'd0, 16'd16);
      low = $urandom_range(1, 8);
      reqs.delete();
      for (int cycle = 0; cycle < low + 8; cycle++) begin
        reqs.push_back((cycle == low + 2) ? wr(REG_KEY, 32'(SERVICE_KEY1)) : reg_req_t'('0));
      end
      reset_cycles(reqs, 0, low, rsps);
      report.check(rsps[low+3].valid === 1'b1 && rsps[low+3].error === 1'b1,
                   "sysrst_release_busy: a key in the first cycle after the release without error");
      wait_not_busy(done);
      read(REG_STATE, value);
      report.check(!value[STATE_KEY_FIRST],
                   "sysrst_release_busy: a key in the first cycle after the release was sent");
      reqs.delete();
      for (int cycle = 0; cycle < low + 8; cycle++) begin
        reqs.push_back((cycle == low + 4) ? wr(REG_KEY, 32'(SERVICE_KEY1)) : reg_req_t'('0));
      end
      reset_cycles(reqs, 0, low, rsps);
      report.check(
          rsps[low+5].valid === 1'b1 && rsps[low+5].error === 1'b0,
          "sysrst_release_busy: a key in the third cycle after the release answered an error");
      wait_not_busy(done);
      read(REG_STATE, value);
      report.check(value[STATE_KEY_FIRST],
                   "sysrst_release_busy: a key in the third cycle after the release not sent");
      expect_cause(5'b00000, "keys around a system reset release");
    endtask

    // ---------------------------------------------------------------------
    // Reset pulses shorter than a bus cycle, between two bus edges: rst_ni
    // (reset_glitch) and por_ni (por_glitch), each after 20 bus cycles with
    // no request. The pulse falls GLITCH_FALL after a falling bus edge
    // (200 ps into the low phase, moved to the grid's reset slot) and rises
    // GLITCH_WIDTH later, long before the next rising edge (the low phase
    // lasts at least BUS_HALF); the model takes both changes as they come.
    // ---------------------------------------------------------------------
    localparam int unsigned GLITCH_FALL = 202;
    localparam int unsigned GLITCH_WIDTH = 400;
    localparam bus_data_t ID_WORD = {16'h5744, 8'h00, 8'h01};

    // Waits for a falling bus edge, then pulses the system reset pin (or the
    // power-on reset pin) low; checks irq_o and the response off during the
    // pulse and before the next edge, rst_req_o too for the power-on reset.
    task automatic glitch_pulse(bit por, string name);
      longint unsigned bus_edges_before;
      longint unsigned wd_edges_before;
      @(negedge cvif.bus_clk);
      bus_edges_before = cvif.bus_edges;
      wd_edges_before  = cvif.wd_edges;
      #(GLITCH_FALL);
      report.check(pvif.irq === 1'b1 && (!por || pvif.rst_req === 1'b1), $sformatf(
                   "%s: irq_o %b, rst_req_o %b just before the reset pulse, 1 due (rst_req_o only before a power-on reset)",
                   name,
                   pvif.irq,
                   pvif.rst_req
                   ));
      if (por) begin
        cvif.wd_rst_n = 1'b0;
        clk.wd_resets++;
      end else begin
        cvif.bus_rst_n = 1'b0;
        clk.bus_resets++;
      end
      #(GLITCH_WIDTH / 2);
      glitch_pins_off(por, name, "in the middle of the reset pulse");
      #(GLITCH_WIDTH - GLITCH_WIDTH / 2);
      if (por) cvif.wd_rst_n = 1'b1;
      else cvif.bus_rst_n = 1'b1;
      #(wdog_tb_clk_pkg::GRID / 2);
      glitch_pins_off(por, name, "after the reset pulse, before the next edge");
      report.check(cvif.bus_edges == bus_edges_before && (!por || cvif.wd_edges == wd_edges_before),
                   $sformatf(
                   "%s: bench: an edge of a clock the pin resets inside the reset pulse", name));
    endtask

    function void glitch_pins_off(bit por, string name, string when);
      report.check(pvif.irq === 1'b0 && bvif.rsp.valid === 1'b0 && (!por || pvif.rst_req === 1'b0),
                   $sformatf(
                   "%s: %s: irq_o %b, rsp.valid %b, rst_req_o %b; 0 due (rst_req_o only in a power-on reset)",
                   name,
                   when,
                   pvif.irq,
                   bvif.rsp.valid,
                   pvif.rst_req
                   ));
    endfunction

    // The first edges after the pulse: a read of ID presented at the second
    // and at the third; the registers are in reset at the second and answer
    // from the third (two release edges).
    task automatic glitch_release(string name);
      reg_rsp_t rsp;
      realign();
      drv.check_rule = 1'b0;
      drv.drive_cycle(rd(REG_ID), rsp);
      report.check(rsp.valid === 1'b0, $sformatf(
                   "%s: a response at the second edge after the pulse", name));
      drv.drive_cycle(rd(REG_ID), rsp);
      report.check(rsp.valid === 1'b0, $sformatf(
                   "%s: the read at the second edge after the pulse was answered", name));
      drv.drive_cycle('0, rsp);
      report.check(rsp.valid === 1'b1 && rsp.error === 1'b0 && rsp.rdata === ID_WORD, $sformatf(
                   "%s: the read of ID at the third edge after the pulse answered valid %b error %b rdata 0x%08h, ID due",
                   name,
                   rsp.valid,
                   rsp.error,
                   rsp.rdata
                   ));
      drv.reset_seen();
      last_cb_time = $time;
    endtask

    // Waits until the violation's STATUS bit has crossed and irq_o is on.
    task automatic wait_irq(string name);
      int unsigned spent;
      spent = 0;
      while (pvif.irq !== 1'b1 && spent < 10000) begin
        tick();
        spent++;
      end
      report.check(pvif.irq === 1'b1, $sformatf("%s: no interrupt after the violation", name));
    endtask

    function void expect_word(string name, string what, bit [31:0] got, bit [31:0] want);
      report.check(got == want, $sformatf("%s: %s: 0x%08h, 0x%08h due", name, what, got, want));
    endfunction

    // A system-reset pulse between two bus edges: the bus registers reset
    // at once and leave reset two bus edges later; the watchdog domain and
    // the mirror are untouched (still enabled, locked, cause kept), and the
    // watchdog runs on to its expiry.
    task automatic test_reset_glitch();
      bit [31:0] value;
      bit done;
      int unsigned spent;
      setup(24'd400, 24'd400, 24'd0, 16'd16, 16'd300);
      write(REG_KEY, 32'h0000_0BAD);
      spent = 0;
      while (pvif.rst_req !== 1'b1 && spent < 10000) begin
        tick();
        spent++;
      end
      report.check(pvif.rst_req === 1'b1, "reset_glitch: no reset request after a bad key");
      wait_irq("reset_glitch");
      idle(20);
      glitch_pulse(1'b0, "reset_glitch");
      glitch_release("reset_glitch");
      read(REG_STATUS, value);
      expect_word("reset_glitch", "STATUS after the pulse", value, 32'h0);
      read(REG_IRQ_EN, value);
      expect_word("reset_glitch", "IRQ_EN after the pulse", value, 32'h0);
      read(REG_CLKMON, value);
      expect_word("reset_glitch", "CLKMON after the pulse", value, 32'(TB_CFG.clkmon_reset));
      report.check(pvif.irq === 1'b0, "reset_glitch: irq_o on after the pulse");
      wait_not_busy(done);
      report.check(done, "reset_glitch: BUSY stayed high after the pulse");
      read(REG_STATE, value);
      report.check(value[STATE_EN], "reset_glitch: the watchdog no longer enabled after the pulse");
      read(REG_CAUSE, value);
      expect_word("reset_glitch", "CAUSE after the pulse (survives)", value,
                  32'(1) << CAUSE_BADKEY);
      read(REG_RELOAD, value);
      expect_word("reset_glitch", "RELOAD after the pulse (survives)", value, 32'd400);
      // Normal operation: the interrupt enabled again, the watchdog expires
      // unserviced.
      write(REG_IRQ_EN, 32'h7);
      spent = 0;
      while (!model.cause_q[CAUSE_EXPIRE] && spent < 200000) begin
        tick();
        spent++;
      end
      idle(4 * int'(clk.wd_period_in_bus()) + 20);
      report.check(pvif.irq === 1'b1, "reset_glitch: no interrupt at the expiry after the pulse");
      expect_cause(5'b00101, "expiry after the system-reset pulse");
    endtask

    // A power-on-reset pulse between two bus edges and between two watchdog
    // edges, during a reset-request pulse: everything resets at once (the
    // reset request too) and leaves reset two edges of its own clock later;
    // back to CFG values, unlocked, cause cleared, and a new program runs to
    // its expiry.
    task automatic test_por_glitch();
      bit [31:0] value;
      bit done;
      int unsigned spent;
      setup(24'd3000, 24'd3000, 24'd0, 16'd1000, 16'd300);
      write(REG_KEY, 32'h0000_0BAD);
      spent = 0;
      while (pvif.rst_req !== 1'b1 && spent < 10000) begin
        tick();
        spent++;
      end
      report.check(pvif.rst_req === 1'b1, "por_glitch: no reset request after a bad key");
      wait_irq("por_glitch");
      idle(20);
      // Right after a watchdog edge, so that the pulse also falls between
      // two watchdog edges (the watchdog period is at least two bus periods).
      @(posedge cvif.wd_clk);
      glitch_pulse(1'b1, "por_glitch");
      glitch_release("por_glitch");
      report.check(pvif.rst_req === 1'b0, "por_glitch: rst_req_o on after the pulse");
      wait_snapshot();
      read(REG_STATE, value);
      report.check(!value[STATE_EN], "por_glitch: still enabled after the power-on-reset pulse");
      read(REG_RELOAD, value);
      expect_word("por_glitch", "RELOAD after the pulse", value, 32'(TB_CFG.reload_reset));
      read(REG_WINDOW, value);
      expect_word("por_glitch", "WINDOW after the pulse", value, 32'(TB_CFG.window_reset));
      read(REG_RESP, value);
      expect_word("por_glitch", "RESP after the pulse", value, 32'(TB_CFG.resp_len_reset));
      read(REG_CLKMON, value);
      expect_word("por_glitch", "CLKMON after the pulse", value, 32'(TB_CFG.clkmon_reset));
      read(REG_CAUSE, value);
      expect_word("por_glitch", "CAUSE after the pulse", value, 32'h0);
      read(REG_COUNT, value);
      expect_word("por_glitch", "COUNT after the pulse", value, 32'(TB_CFG.reload_reset));
      read(REG_STATUS, value);
      expect_word("por_glitch", "STATUS after the pulse", value, 32'h0);
      read(REG_IRQ_EN, value);
      expect_word("por_glitch", "IRQ_EN after the pulse", value, 32'h0);
      // Normal operation: unlocked, a new program enabled runs to its expiry.
      write(REG_RELOAD, 32'd100);
      wait_not_busy(done);
      read(REG_RELOAD, value);
      expect_word("por_glitch", "RELOAD written after the pulse", value, 32'd100);
      write(REG_WINDOW, 32'd100);
      wait_not_busy(done);
      write(REG_CTRL, 32'h1);
      wait_not_busy(done);
      report.check(done && model.en_q, "por_glitch: the watchdog did not enable after the pulse");
      spent = 0;
      while (pvif.rst_req !== 1'b1 && spent < 100000) begin
        tick();
        spent++;
      end
      report.check(pvif.rst_req === 1'b1, "por_glitch: no reset request at the expiry");
      expect_cause(5'b00001, "expiry after the power-on-reset pulse");
    endtask

    // ---------------------------------------------------------------------
    // Run and verdict
    // ---------------------------------------------------------------------
    task automatic run();
      longint unsigned cycles;
      bit conditions;
      if (!$value$plusargs("test=%s", test_name)) test_name = "random";
      void'($value$plusargs("trace_from=%d", trace_from));
      void'($value$plusargs("trace_to=%d", trace_to));
      covers.ratio(clk.ratio);
      // The package's default CFG against the specification's table
      // (Interfaces, wdog_cfg_t): the bench runs the block with it.
      report.check(
          TB_CFG.reload_reset == 24'hFF_FFFF && TB_CFG.window_reset == 24'hFF_FFFF &&
                       TB_CFG.warn_reset == 24'd0 && TB_CFG.resp_len_reset == 16'd64 &&
                       TB_CFG.resp_len_min == 16'd16 && TB_CFG.clkmon_reset == 16'd256 &&
                       TB_CFG.bclk_timeout == 8'd32,
          "WDOG_CFG_DEFAULT differs from the specification's defaults");
      if (!$value$plusargs("cycles=%d", cycles)) cycles = 300000;
      wait_snapshot();
      case (test_name)
        "random": random_test(cycles);
        "svc_at_window": test_svc_at_window();
        "svc_above_window": test_svc_above_window();
        "svc_at_zero": test_svc_at_zero();
        "first_key_expiry": test_first_key_expiry();
        "bad_keys": test_bad_keys();
        "sysrst_in_pulse": test_sysrst_in_pulse();
        "por_locked": test_por_locked();
        "wclk_stop": test_wclk_stop();
        "bclk_stop": test_bclk_stop();
        "locked_write": test_locked_write();
        "resp_floor": test_resp_floor();
        "bad_bus": test_bad_bus();
        "sysrst_first_cycles": test_sysrst_first_cycles();
        "sysrst_release_busy": test_sysrst_release_busy();
        "reset_glitch": test_reset_glitch();
        "por_glitch": test_por_glitch();
        "all": begin
          test_svc_at_window();
          test_svc_above_window();
          test_svc_at_zero();
          test_first_key_expiry();
          test_bad_keys();
          test_sysrst_in_pulse();
          test_por_locked();
          test_wclk_stop();
          test_bclk_stop();
          test_locked_write();
          test_resp_floor();
          test_bad_bus();
          test_sysrst_first_cycles();
          test_sysrst_release_busy();
        end
        default: report.error($sformatf("unknown +test=%s", test_name));
      endcase
      idle(8 * int'(clk.wd_period_in_bus()) + 20);
      finish();
    endtask

    function void print_targets();
      report.target($sformatf(
                    "wdog violation response: worst %0d watchdog clocks over %0d violations, required at most %0d (make test, bench wdog_top, %s)",
                    worst_response,
                    viol_measured,
                    RESPONSE_MAX,
                    test_name
                    ));
      report.target($sformatf(
                    "wdog service crossing: worst %0d watchdog clocks from the second key's write to the capture over %0d services, required at most %0d (make test, bench wdog_top, %s)",
                    service_ledger.worst,
                    service_ledger.arrived,
                    CAPTURE_MAX,
                    test_name
                    ));
      report.target($sformatf(
                    "wdog counter readback: %0d COUNT reads, %0d torn, %0d older than the bound of %0d checked, required 0 torn (make test, bench wdog_top, %s)",
                    count_reads - count_before_snapshot,
                    count_torn,
                    count_aged,
                    count_age_checked,
                    test_name
                    ));
    endfunction

    function void finish();
      bit conditions;
      string detail;
      conditions = bus_checks > 0 && wd_checks > 0;
      // Every test with a violation measures its response.
      if (!(test_name inside {
              "svc_at_window", "wclk_stop", "locked_write", "resp_floor", "sysrst_release_busy"
          }))
        conditions &= viol_measured > 0;
      if (test_name == "random") begin
        conditions &= model.services > 0 && model.earlies > 0 && model.badkeys > 0 &&
            model.expiries > 0 && count_reads > 0 && service_ledger.arrived > 0 &&
            lock_attempts > 0 && clk.wd_stops > 0 && clk.bus_stops > 0 && clk.bus_resets > 0 &&
            clk.both_resets + clk.wd_resets > 0;
        if (upsets_on) conditions &= upsets > 0 && model.cmps > 0;
      end
      // The figures of the targets come from the random runs and the run of
      // all directed corners (a single corner's run prints its checks only).
      if (test_name inside {"random", "all"}) print_targets();
      detail = $sformatf(
          {
            ", %s: %0d bus and %0d watchdog edges compared, %0d reads, %0d writes, %0d error",
            " responses; model: %0d commands, %0d services (%0d at W), %0d early (%0d at W + 1),",
            " %0d bad keys, %0d expiries (%0d second keys at 0), %0d compare, %0d bus-clock,",
            " %0d warnings, %0d cause clears, %0d takes; %0d epochs, %0d lock attempts,",
            " %0d busy writes, %0d bad accesses, %0d upsets; clocks: ratio %0.2f, %0d/%0d",
            " stops (bus/watchdog), resets %0d/%0d/%0d (system/power-on/both), %0d in a pulse;",
            " command capture %s"
          },
          test_name,
          bus_checks,
          wd_checks,
          reads,
          writes,
          error_responses,
          model.commands_judged,
          model.services,
          services_at_window,
          model.earlies,
          earlies_above_window,
          model.badkeys,
          model.expiries,
          k2_at_zero,
          model.cmps,
          model.bclks,
          model.warnings,
          model.clears,
          model.takes,
          epochs,
          lock_attempts,
          busy_writes,
          bad_accesses,
          upsets,
          clk.ratio,
          clk.bus_stops,
          clk.wd_stops,
          clk.bus_resets,
          clk.wd_resets,
          clk.both_resets,
          sys_resets_in_pulse,
          capture_ledger.summary()
      );
      report.finish(detail, conditions);
    endfunction
  endclass

endpackage
