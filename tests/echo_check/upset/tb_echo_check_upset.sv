// Single-bit upset campaign of echo_check. Each workload of the top bench
// runs once upset-free against the bench's model and is recorded: inputs,
// pins and every flop. Each upset restores a recorded cycle's flops, flips
// one bit through VPI and is classed against the recording.
module tb_echo_check_upset;

  import ec_upset_pkg::*;

  typedef ec_top_pkg::stim_t stim_t;

  localparam int unsigned WATCHDOG_CYCLES = 40_000_000;
  localparam int unsigned REQUIRED_UPSETS = 2000;
  localparam int unsigned REQUIRED_PERMILLE = 990;
  // Cycles between full-state compares of an upset run with the recording;
  // equal state means the rest of the run is the recording's.
  localparam int CONVERGE_STRIDE = 4;

  logic clk;

  ec_tb_clock u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(WATCHDOG_CYCLES),
      .clk_o           (clk)
  );

  ec_top_if tif ();
  assign tif.clk = clk;

  echo_check #(
      .CFG(ec_top_pkg::TB_CFG)
  ) dut (
      .clk_i        (tif.clk),
      .rst_ni       (tif.rst_ni),
      .prog_req_i   (tif.prog_req),
      .prog_err_o   (tif.prog_err),
      .cfg_req_i    (tif.cfg_req),
      .cfg_ack_o    (tif.cfg_ack),
      .in_i         (tif.in_vec),
      .out_o        (tif.out_vec),
      .fault_o      (tif.fault),
      .fault_cause_o(tif.fault_cause)
  );

  assign tif.retire = dut.u_pipe.retire_o;

  // ---------------------------------------------------------------------------
  // Recording of one workload, indexed by the rising edge p counted from the
  // start of the workload: inputs sampled at edge p, pins and flops sampled
  // in the cycle that edge starts
  // ---------------------------------------------------------------------------
  stim_t rec_in[$];
  logic rec_rst[$];
  pins_t rec_pins[$];
  // Recorder state, shared by the recorder process and the run that starts
  // and stops it.
  bit recording;
  int rec_edges;
  bit rec_started[$];
  bit rec_switching[$];
  string rec_phase[$];
  int run_first;
  int run_last;
  int rec_len;

  ec_upset_population pop;
  ec_upset_tally tally;
  int store_set;
  int errors;
  int unsigned checks;
  int misses_listed;

  function automatic void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR %s", msg);
  endfunction

  function automatic void expect_true(bit cond, string msg);
    checks++;
    if (!cond) error(msg);
  endfunction

  function automatic pins_t sample_pins();
    pins_t p;
    p.out_vec = tif.out_vec;
    p.fault = tif.fault;
    p.cfg_ack = tif.cfg_ack;
    p.prog_err = tif.prog_err;
    p.cause = tif.fault_cause;
    return p;
  endfunction

  function automatic void drive(stim_t s);
    tif.cfg_req  = s.cfg_req;
    tif.prog_req = s.prog_req;
    tif.in_vec   = s.in_vec;
  endfunction

  // ---------------------------------------------------------------------------
  // Upset-free run of one workload: the top bench's random test, checked by
  // its scoreboard against the model, and a tail of running with inputs
  // changing every cycle that gives every upset its observation window
  // ---------------------------------------------------------------------------
  task automatic golden_run(int unsigned seed, ec_top_pkg::ec_knobs knobs, int tail, output bit ok);
    ec_top_pkg::ec_env env;
    ec_top_pkg::ec_random_test rnd;
    rec_in.delete();
    rec_rst.delete();
    rec_pins.delete();
    rec_started.delete();
    rec_switching.delete();
    rec_phase.delete();
    cmn_upset_clear(pop.full_set);
    cmn_upset_clear(pop.rest_set);
    cmn_upset_clear(pop.arch_set);
    cmn_upset_clear(store_set);
    env = new(tif, seed, $sformatf("upset workload seed %0d", seed));
    rnd = new(env, seed, knobs);
    rec_edges = 0;
    recording = 1'b1;
    // Start right after a falling edge: the random test's power-on asserts
    // the reset before the next rising edge and holds it over one to four
    // edges. The program store, arrays and write register, keeps whatever
    // it holds (no reset): it is recorded here (slot 0) and restored for
    // the control replay from reset.
    @(negedge clk);
    cmn_upset_record(store_set, 0);
    fork
      begin : recorder
        while (recording) begin
          @(posedge clk);
          rec_in.push_back('{cfg_req: tif.cfg_req, prog_req: tif.prog_req, in_vec: tif.in_vec});
          rec_rst.push_back(tif.rst_ni);
          rec_started.push_back(env.model.started);
          rec_switching.push_back(env.model.sw_state != ec_top_pkg::ST_IDLE);
          rec_phase.push_back(env.model.sw_state.name());
          @(negedge clk);
          rec_pins.push_back(sample_pins());
          cmn_upset_record(pop.full_set, rec_edges);
          // The architectural state, the program store (slot 1) and the
          // rest of the flops of the last recorded cycle.
          cmn_upset_record(pop.arch_set, 0);
          cmn_upset_record(store_set, 1);
          cmn_upset_record(pop.rest_set, 0);
          rec_edges++;
        end
      end
    join_none
    // Assertions stand down for the power-on edge, as in the top bench.
    $assertoff(0, dut);
    fork
      begin
        @(posedge clk);
        #1;
        $asserton(0, dut);
      end
    join_none
    rnd.run();
    run_last = rec_edges - 1;
    env.run_cycles(tail);
    recording = 1'b0;
    @(posedge clk);
    @(negedge clk);
    #1;
    rec_len   = rec_pins.size();
    run_first = -1;
    foreach (rec_started[i]) begin
      if (rec_started[i] && run_first < 0) run_first = i;
    end
    ok = 1'b1;
    // The power-on reset comes before the engine starts; a reset in the
    // running part would need its exact timing within the cycle replayed.
    foreach (rec_rst[i]) begin
      if (rec_rst[i] !== 1'b1 && (run_first < 0 || i >= run_first)) begin
        ok = 1'b0;
        error($sformatf("seed %0d: reset at edge %0d of the running part", seed, i));
        break;
      end
    end
    checks++;
    if (env.sb.errors != 0) begin
      ok = 1'b0;
      error(
          $sformatf(
          "seed %0d: upset-free run failed the top bench's checks (%0d errors)", seed, env.sb.errors
          ));
    end
    foreach (rec_pins[i]) begin
      if (rec_pins[i].fault !== 1'b0) begin
        ok = 1'b0;
        error($sformatf("seed %0d: fault_o high in cycle %0d of the upset-free run", seed, i));
        break;
      end
    end
    if (run_first < 0 || run_last - run_first < 100) begin
      ok = 1'b0;
      error($sformatf("seed %0d: no running part to draw upset cycles from", seed));
    end
    $display(
        "workload seed %0d: %0d cycles recorded, running part cycles %0d to %0d, window at least %0d cycles, %0d retirements checked by the top bench",
        seed, rec_len, run_first, run_last, rec_len - 1 - run_last, env.sb.ret_checked);
  endtask

  // ---------------------------------------------------------------------------
  // Control replays: show that a replay gives the recording back exactly, so
  // that every difference of an upset run is the upset's
  // ---------------------------------------------------------------------------
  // From reset, with the store (arrays and write register) restored to its
  // recorded contents and assertions on. As in the upset-free run they
  // stand down for the power-on edge, and here for the edge into reset
  // before it too: the store is restored after that edge, so the write
  // register holds its power-up value at an edge that follows one in reset.
  task automatic control_from_reset(int unsigned seed);
    int diff;
    int first_bad;
    first_bad = -1;
    @(negedge clk);
    $assertoff(0, dut);
    tif.rst_ni = 1'b0;
    drive('{cfg_req: '0, prog_req: '0, in_vec: '0});
    @(negedge clk);
    cmn_upset_restore(store_set, 0);
    drive(rec_in[0]);
    #2;
    tif.rst_ni = rec_rst[0];
    for (int p = 0; p < rec_len; p++) begin
      @(posedge clk);
      @(negedge clk);
      if (p == 0) $asserton(0, dut);
      // The reset level each edge saw; the power-on reset is released
      // between edges, as the top bench's driver does it.
      if (p + 1 < rec_len) tif.rst_ni = rec_rst[p+1];
      diff = cmn_upset_first_diff(pop.full_set, p);
      if ((sample_pins() !== rec_pins[p] || diff >= 0) && first_bad < 0) begin
        first_bad = p;
        error($sformatf(
              "seed %0d: replay from reset differs from the recording in cycle %0d (%s)",
              seed,
              p,
              diff >= 0 ? pop.full_names[diff] : "pins"
              ));
      end
      if (p + 1 < rec_len) drive(rec_in[p+1]);
    end
    checks++;
    $display("control: replay from reset of seed %0d matched the recording in all %0d cycles: %s",
             seed, rec_len, first_bad < 0 ? "yes" : "NO");
  endtask

  // Restores the flops of recorded cycle p and the inputs of that cycle, just
  // after a rising edge: the state the recording had after its edge p.
  task automatic restore_cycle(int p);
    @(posedge clk);
    #1;
    drive(rec_in[p]);
    tif.rst_ni = 1'b1;
    cmn_upset_restore(pop.full_set, p);
  endtask

  // ---------------------------------------------------------------------------
  // One upset: restore cycle p, flip the bit, follow the pins cycle by cycle
  // against the recording until the class is decided
  // ---------------------------------------------------------------------------
  typedef struct {
    upset_class_e cls;
    int first_diff;
    string first_pin;
    int fault_rise;
    bit prog_err_differs;
    bit cause_differs;
    bit store_differs;
    bit other_differs;
    bit safe_side_flag;
    int end_cycle;
  } outcome_t;

  // The counted pins that differ in one cycle, and whether every difference
  // is on the pin's safe side (cfg_ack_o low, out_o at SAFE_OUT).
  function automatic string counted_diff(pins_t now, pins_t want, output bit safe_side);
    string pins;
    pins = "";
    safe_side = 1'b1;
    for (int k = 0; k < int'(ec_pkg::NOUT); k++) begin
      if (now.out_vec[k] !== want.out_vec[k]) begin
        pins = {pins, pins == "" ? "" : ",", $sformatf("out_o[%0d]", k)};
        if (now.out_vec[k] !== ec_top_pkg::TB_SAFE_OUT[k]) safe_side = 1'b0;
      end
    end
    if (now.cfg_ack !== want.cfg_ack) begin
      pins = {pins, pins == "" ? "" : ",", "cfg_ack_o"};
      if (now.cfg_ack !== 1'b0) safe_side = 1'b0;
    end
    if (now.fault !== want.fault) begin
      pins = {pins, pins == "" ? "" : ",", "fault_o"};
      safe_side = 1'b0;
    end
    return pins;
  endfunction

  task automatic run_upset(target_t tgt, int p, bit flip, bit stop_early, output outcome_t r);
    pins_t now;
    string pins;
    bit safe_side;
    bit decided;
    int bit_before;
    r = '{
        cls: CLASS_MASKED,
        first_diff: -1,
        first_pin: "",
        fault_rise: -1,
        prog_err_differs: 0,
        cause_differs: 0,
        store_differs: 0,
        other_differs: 0,
        safe_side_flag: 0,
        end_cycle: -1
    };
    decided = 1'b0;
    restore_cycle(p);
    if (flip) begin
      bit_before = cmn_upset_bit(tgt.var_id, tgt.bit_index);
      cmn_upset_flip(tgt.var_id, tgt.bit_index);
      checks++;
      if (cmn_upset_bit(tgt.var_id, tgt.bit_index) == bit_before) begin
        error($sformatf(
              "upset of %s bit %0d in cycle %0d could not be applied", tgt.name, tgt.bit_index, p));
        r.cls = NUM_CLASSES;
        return;
      end
    end
    for (int q = p; q < rec_len; q++) begin
      if (q > p) @(posedge clk);
      @(negedge clk);
      now = sample_pins();
      if (q + 1 < rec_len) drive(rec_in[q+1]);
      // A control restore without a flip must stay on the recording's
      // state in every cycle, not only on its pins.
      if (!flip && cmn_upset_first_diff(pop.full_set, q) >= 0) r.other_differs = 1'b1;
      if (now.prog_err !== rec_pins[q].prog_err) r.prog_err_differs = 1'b1;
      if (now.cause !== rec_pins[q].cause) r.cause_differs = 1'b1;
      pins = counted_diff(now, rec_pins[q], safe_side);
      if (now.fault === 1'b1 && r.fault_rise < 0) begin
        r.fault_rise = q;
        if (!decided) begin
          // fault_o rose no later than the first counted difference, or the
          // only earlier difference was on the safe side in the cycle before.
          if (r.first_diff < 0 || r.first_diff == q) begin
            r.cls = CLASS_FLAGGED;
          end else if (r.first_diff == q - 1 && r.safe_side_flag) begin
            r.cls = CLASS_FLAGGED;
          end else begin
            r.cls = CLASS_MISSED;
          end
          decided = 1'b1;
        end
      end
      if (pins != "" && r.first_diff < 0) begin
        r.first_diff = q;
        r.first_pin = pins;
        r.safe_side_flag = safe_side;
      end
      // A difference with no fault_o in its cycle is a miss, unless it is on
      // the safe side and fault_o rises in the next cycle.
      if (!decided && r.first_diff >= 0 && (q > r.first_diff || !r.safe_side_flag)) begin
        r.cls   = CLASS_MISSED;
        decided = 1'b1;
      end
      if (stop_early && decided && r.cls == CLASS_FLAGGED) begin
        r.end_cycle = q;
        return;
      end
      // Back on the recording: nothing further can differ.
      if (stop_early && ((q - p) % CONVERGE_STRIDE == 0 || q == rec_len - 1)) begin
        if (cmn_upset_first_diff(pop.full_set, q) < 0) begin
          r.end_cycle = q;
          return;
        end
      end
    end
    r.end_cycle = rec_len - 1;
    if (!decided) begin
      r.cls = (cmn_upset_first_diff(pop.arch_set, 0) < 0) ? CLASS_MASKED : CLASS_LATENT;
    end
    // The program store (arrays and write register: a word on its way into
    // the store is store state) and the other flops, each on its own.
    if (r.cls == CLASS_MASKED) begin
      if (cmn_upset_first_diff(store_set, 1) >= 0) r.store_differs = 1'b1;
      if (cmn_upset_first_diff(pop.rest_set, 0) >= 0) r.other_differs = 1'b1;
    end
  endtask

  // One drawn upset: run, tally and, for a miss, print it.
  task automatic one_upset(target_t tgt, int p, int unsigned seed, output upset_class_e cls);
    outcome_t r;
    run_upset(tgt, p, 1'b1, 1'b1, r);
    cls = r.cls;
    if (r.cls == NUM_CLASSES) return;
    tally.add(tgt.unit, r.cls);
    if (r.prog_err_differs) tally.prog_err_differs++;
    if (r.cause_differs) tally.cause_differs++;
    if (r.store_differs) tally.store_differs++;
    if (r.other_differs) tally.other_differs++;
    if (r.cls == CLASS_FLAGGED) begin
      if (r.first_diff >= 0 && r.first_diff < r.fault_rise) tally.flagged_by_safe_side++;
      if (r.fault_rise - p > tally.fault_latency_max) tally.fault_latency_max = r.fault_rise - p;
    end
    if (r.cls == CLASS_MISSED) begin
      $display(
          "MISS %s bit %0d upset in cycle %0d (seed %0d, switch state %s): first wrong value on %s in cycle %0d (%0d after the upset); fault_o rose: %s; prog_err_o differed: %s",
          tgt.name, tgt.bit_index, p, seed, rec_phase[p], r.first_pin, r.first_diff,
          r.first_diff - p, r.fault_rise >= 0 ? $sformatf("yes, cycle %0d", r.fault_rise) : "no",
          r.prog_err_differs ? "yes" : "no");
      misses_listed++;
    end
    if ($test$plusargs("verbose"))
      $display(
          "upset %s bit %0d cycle %0d: %s (first diff %0d %s, fault %0d, end %0d)",
          tgt.name,
          tgt.bit_index,
          p,
          class_name(
              r.cls
          ),
          r.first_diff,
          r.first_pin,
          r.fault_rise,
          r.end_cycle
      );
  endtask

  // ---------------------------------------------------------------------------
  // Campaign
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned seed;
    int cycles;
    int hazard;
    int branch;
    int gap;
    int reload_pm;
    int pending_pct;
    int drop_pct;
    int bounce_pct;
  } workload_t;

  function automatic void read_workloads(string path, ref workload_t list[$]);
    int fd;
    string line;
    workload_t w;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("workload list %s cannot be read", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %d",
              w.seed,
              w.cycles,
              w.hazard,
              w.branch,
              w.gap,
              w.reload_pm,
              w.pending_pct,
              w.drop_pct,
              w.bounce_pct
          ) != 9) begin
        error($sformatf("workload line not understood: %s", line));
        continue;
      end
      list.push_back(w);
    end
    $fclose(fd);
  endfunction

  initial begin
    string flop_path;
    string workload_path;
    int unsigned seed;
    int unsigned upsets;
    int tail;
    workload_t workloads[$];
    string focus_spec;
    upset_class_e cls;
    ec_focus_item focus[$];
    int switch_cycles[$];
    ec_top_pkg::ec_rng rng;
    ec_top_pkg::ec_knobs knobs;
    outcome_t r;
    bit ok;
    int per_workload;
    int done;
    int good;
    errors = 0;
    checks = 0;
    misses_listed = 0;
    tif.rst_ni = 1'b1;
    tif.cfg_req = '0;
    tif.prog_req = '0;
    tif.in_vec = '0;
    if (!$value$plusargs("population=%s", flop_path)) flop_path = "flops.txt";
    if (flop_path[0] != "/") flop_path = {cmn_upset_exe_dir(), "/", flop_path};
    if (!$value$plusargs("workloads=%s", workload_path))
      workload_path = "tests/cases/echo_check_upset_workloads.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("upsets=%d", upsets)) upsets = REQUIRED_UPSETS;
    if (!$value$plusargs("window=%d", tail)) tail = 2000;
    // A focused run draws from a few flop variables, each given as name or
    // name@switch (cycles only from the switches' drain, load and ack), for
    // the upsets a uniform draw reaches too rarely: +upsets= each, no
    // TARGET line, and it passes only with no miss at all.
    if ($value$plusargs("focus=%s", focus_spec)) begin
      int from;
      from = 0;
      for (int i = 0; i <= focus_spec.len(); i++) begin
        if (i == focus_spec.len() || focus_spec[i] == ",") begin
          ec_focus_item item;
          if (i > from) begin
            item = new(focus_spec.substr(from, i - 1));
            focus.push_back(item);
          end
          from = i + 1;
        end
      end
    end
    rng = new(seed);
    pop = new();
    tally = new();
    store_set = cmn_upset_new_set();
    $display("echo_check upset campaign: flop list %s, workloads %s, draw seed %0d", flop_path,
             workload_path, seed);
    pop.load(flop_path);
    foreach (pop.problems[i]) error(pop.problems[i]);
    begin
      string store_names[$];
      ec_upset_population::store_state_names(store_names);
      foreach (store_names[i]) begin
        if (pop.var_ids.exists(store_names[i]) && pop.var_ids[store_names[i]] >= 0)
          cmn_upset_add(store_set, pop.var_ids[store_names[i]]);
        else error($sformatf("program store state %s not in the flop list", store_names[i]));
      end
    end
    pop.report();
    foreach (focus[f]) begin
      foreach (pop.targets[i])
      if (pop.targets[i].name == focus[f].name) focus[f].bits.push_back(pop.targets[i]);
      if (focus[f].bits.size() == 0)
        error($sformatf("focus variable %s holds no upset target", focus[f].name));
    end
    read_workloads(workload_path, workloads);
    expect_true(workloads.size() > 0, "no workload");
    expect_true(pop.targets.size() > 0, "no upset target");
    if (errors != 0 || workloads.size() == 0 || pop.targets.size() == 0) begin
      $display("TEST FAILED: %0d errors before the first upset", errors);
      $fatal(1, "upset campaign failed");
    end
    done = 0;
    foreach (workloads[w]) begin
      knobs = new();
      knobs.cycles = longint'(workloads[w].cycles);
      knobs.resets = 0;
      knobs.hazard_lo = workloads[w].hazard;
      knobs.hazard_hi = workloads[w].hazard;
      knobs.branch_lo = workloads[w].branch;
      knobs.branch_hi = workloads[w].branch;
      knobs.gap_max = workloads[w].gap;
      knobs.reload_pm = workloads[w].reload_pm;
      knobs.pending_write_pct = workloads[w].pending_pct;
      knobs.drop_pct = workloads[w].drop_pct;
      knobs.bounce_pct = workloads[w].bounce_pct;
      golden_run(workloads[w].seed, knobs, tail, ok);
      if (!ok) continue;
      control_from_reset(workloads[w].seed);
      // Upsets legitimately break the RTL's invariants: assertions stand
      // down until the next workload's upset-free run.
      $assertoff(0, dut);
      per_workload = (w == workloads.size() - 1) ? int'(upsets) - done :
          int'(upsets) / workloads.size();
      // Control: a restore without a flip follows the recording to the end.
      begin
        int p;
        p = run_first + int'(rng.below(run_last - run_first + 1));
        run_upset(pop.targets[0], p, 1'b0, 1'b0, r);
        expect_true(
            r.cls == CLASS_MASKED && r.first_diff < 0 && !r.prog_err_differs &&
                        !r.cause_differs && !r.store_differs && !r.other_differs,
            $sformatf(
            "seed %0d: restore of cycle %0d without a flip left the recording", workloads[w].seed, p
            ));
        $display("control: restore of cycle %0d of seed %0d without a flip matched to the end: %s",
                 p, workloads[w].seed, (r.cls == CLASS_MASKED && r.first_diff < 0) ? "yes" : "NO");
      end
      switch_cycles.delete();
      for (int c = run_first; c <= run_last; c++) if (rec_switching[c]) switch_cycles.push_back(c);
      if (focus.size() == 0) begin
        for (int i = 0; i < per_workload; i++) begin
          target_t tgt;
          int p;
          tgt = pop.targets[rng.below(pop.targets.size())];
          p   = run_first + int'(rng.below(run_last - run_first + 1));
          one_upset(tgt, p, workloads[w].seed, cls);
        end
      end else begin
        foreach (focus[f]) begin
          if (focus[f].switch_window && switch_cycles.size() == 0) begin
            error($sformatf("seed %0d: no switch cycle to draw from", workloads[w].seed));
            continue;
          end
          for (int i = 0; i < per_workload; i++) begin
            target_t tgt;
            int p;
            tgt = focus[f].bits[rng.below(focus[f].bits.size())];
            p = focus[f].switch_window ? switch_cycles[rng.below(switch_cycles.size())] :
                run_first + int'(rng.below(run_last - run_first + 1));
            focus[f].upsets++;
            one_upset(tgt, p, workloads[w].seed, cls);
            if (cls == CLASS_MISSED) focus[f].missed++;
            if (cls != NUM_CLASSES) focus[f].count[cls]++;
          end
        end
      end
      done += per_workload;
    end
    tally.report();
    $display("latent (no pin difference, no fault, architectural state differs at the end): %0d",
             tally.total[CLASS_LATENT]);
    $display(
        "flagged: %0d, of which %0d with a safe-side pin difference in the cycle before fault_o; worst upset-to-fault_o latency %0d cycles",
        tally.total[CLASS_FLAGGED], tally.flagged_by_safe_side, tally.fault_latency_max);
    $display(
        "diagnostic pins: prog_err_o differed in %0d upsets, fault_cause_o in %0d; masked with the program store (arrays or write register) differing at the end %0d, with other non-architectural state differing %0d",
        tally.prog_err_differs, tally.cause_differs, tally.store_differs, tally.other_differs);
    good = tally.good();
    expect_true(tally.upsets == int'(upsets) * ((focus.size() > 0) ? focus.size() : 1), $sformatf(
                "%0d upsets applied and classified, %0d asked for", tally.upsets, upsets));
    expect_true(misses_listed == tally.total[CLASS_MISSED], "a miss was not listed");
    if (focus.size() > 0) begin
      foreach (focus[f]) begin
        $display(
            "FOCUS %s: %0d of %0d upsets masked or flagged (masked %0d, of them latent %0d, flagged %0d), %0d missed",
            focus[f].describe(), focus[f].upsets - focus[f].missed, focus[f].upsets,
            focus[f].count[CLASS_MASKED] + focus[f].count[CLASS_LATENT],
            focus[f].count[CLASS_LATENT], focus[f].count[CLASS_FLAGGED], focus[f].missed);
        expect_true(focus[f].upsets == int'(upsets) && focus[f].missed == 0, $sformatf(
                    "focused run on %s: %0d misses in %0d upsets",
                    focus[f].describe(),
                    focus[f].missed,
                    focus[f].upsets
                    ));
      end
    end else begin
      expect_true(upsets >= REQUIRED_UPSETS, $sformatf(
                  "%0d upsets drawn, the requirement is %0d", upsets, REQUIRED_UPSETS));
      $display("TARGET upsets masked or flagged: %0d of %0d (%0d.%02d%%) (make test)", good,
               upsets, (good * 100) / int'(upsets), ((good * 10000) / int'(upsets)) % 100);
      expect_true(good * 1000 >= int'(REQUIRED_PERMILLE * upsets), $sformatf(
                  "masked or flagged %0d of %0d is under the required 99%%", good, upsets));
    end
    if (errors == 0) begin
      $display("TEST PASSED: %0d checks, %0d upsets", checks, tally.upsets);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1, "upset campaign failed");
    end
  end

endmodule
