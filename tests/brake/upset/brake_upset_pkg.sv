// Upset campaign of brake: the recording of one workload of the top bench,
// the upset runs (restore, flip, replay with the coil model in the loop)
// and the tally, in one class so that the simulator compiles each task on
// its own.
package brake_upset_pkg;

  import cmn_upset_pkg::*;

  localparam int unsigned REQUIRED_DRAWS = 2000;
  localparam int unsigned F_C = brake_top_pkg::F_C;
  // Cycles between full-state compares with the recording: equal state
  // means the rest of the run is the recording's.
  localparam int CONVERGE_STRIDE = 8;
  localparam string DUT_SCOPE = "tb_brake_upset.dut.";

  // Workload points: the phase of the block in the recorded cycle.
  typedef enum int {
    PH_ENGAGED,
    PH_PULLIN,
    PH_HOLD_ON,
    PH_HOLD_OFF,
    PH_TPULSE,
    PH_FAULTED,
    PH_DISC_A,
    PH_DISC_B,
    NUM_PHASES
  } phase_e;

  function automatic string phase_name(phase_e ph);
    case (ph)
      PH_ENGAGED: return "engaged";
      PH_PULLIN: return "pull-in";
      PH_HOLD_ON: return "hold chop on";
      PH_HOLD_OFF: return "hold chop off";
      PH_TPULSE: return "test pulse";
      PH_FAULTED: return "faulted";
      PH_DISC_A: return "disc, A release";
      default: return "disc, B release";
    endcase
  endfunction

  // What an upset did, against the upset-free run.
  typedef enum int {
    OUT_MASKED,   // no difference on sw_a_o, sw_b_o, fault_o
    OUT_FLAGGED,  // fault_o rose where the recording had it low
    OUT_SW_OFF,   // only a switch off where the recording had it on
    OUT_OTHER,    // another pin difference, not uncommanded
    OUT_MISS,     // both switches on while a command was at engage
    NUM_OUTCOMES
  } outcome_e;

  function automatic string outcome_name(outcome_e o);
    case (o)
      OUT_MASKED: return "masked";
      OUT_FLAGGED: return "flagged (fault latched)";
      OUT_SW_OFF: return "only turned a switch off";
      OUT_OTHER: return "other pin difference";
      default: return "MISS (coil energized uncommanded)";
    endcase
  endfunction

  typedef struct packed {
    logic cmd_a;
    logic cmd_b;
    logic hb;
    logic fb_a;
    logic fb_b;
    cmn_pkg::reg_req_t req;
  } stim_t;

  typedef struct packed {
    logic sw_a;
    logic sw_b;
    logic fault;
  } pins_t;


  class brake_upset_campaign;
    virtual brake_tb_if pins;
    virtual cmn_bus_if  bus;

    function new(virtual brake_tb_if pins_in, virtual cmn_bus_if bus_in);
      pins = pins_in;
      bus  = bus_in;
    endfunction
    // -------------------------------------------------------------------------
    // Recording, indexed by rising edge p from the start of recording: the
    // inputs the edge p + 1 samples, the pins and flops after edge p, the
    // coil model after its step at edge p, the block's phase
    // -------------------------------------------------------------------------
    stim_t rec_next[$];
    pins_t rec_pins[$];
    phase_e rec_phase[$];
    bit rec_engage_qualified[$];
    brake_tb_coil_pkg::brake_tb_coil rec_coil[$];
    bit recording;
    int rec_len;

    cmn_upset_population pop;
    brake_top_pkg::brake_tests env;
    int errors;
    int unsigned checks;
    int outcome_count[NUM_OUTCOMES];
    int outcome_by_phase[NUM_PHASES][NUM_OUTCOMES];
    int miss_cycles;
    int draws;
    // Upset runs still off the recording (flops or coil) at the window's
    // end: their later effect is not observed.
    int not_converged;
    int not_converged_by[NUM_OUTCOMES];
    // Masked runs still off the recording: the first differing variable.
    int latent_var[string];
    string last_diff_name;
    bit last_converged;

    function void error(string msg);
      errors++;
      if (errors <= 30) $display("ERROR %s", msg);
    endfunction

    function void expect_true(bit cond, string msg);
      checks++;
      if (!cond) error(msg);
    endfunction

    function stim_t sample_next();
      stim_t s;
      s.cmd_a = pins.cmd_a;
      s.cmd_b = pins.cmd_b;
      s.hb = pins.hb;
      s.fb_a = pins.fb_a;
      s.fb_b = pins.fb_b;
      s.req = bus.req;
      return s;
    endfunction

    function pins_t sample_pins();
      pins_t p;
      p.sw_a  = pins.sw_a;
      p.sw_b  = pins.sw_b;
      p.fault = pins.fault;
      return p;
    endfunction

    function phase_e phase_now();
      brake_tb_model_pkg::block_model m;
      m = env.model;
      if (m.fault_o()) return PH_FAULTED;
      // A discrepancy, by the command at release: the points where one
      // corrupted view could show both commands at release.
      if (m.views[0].cmd(0) != m.views[0].cmd(1)) return m.views[0].cmd(0) ? PH_DISC_A : PH_DISC_B;
      if (m.last_tp[0] || m.last_tp[1]) return PH_TPULSE;
      if (m.seqs[0].state == brake_tb_model_pkg::ST_PULLIN) return PH_PULLIN;
      if (m.seqs[1].state == brake_tb_model_pkg::ST_HOLD) return m.sw(1) ? PH_HOLD_ON : PH_HOLD_OFF;
      return PH_ENGAGED;
    endfunction

    // -------------------------------------------------------------------------
    // Upset-free run: the top bench's random rounds (no reset in operation,
    // no lock), checked by its scoreboard against the model
    // -------------------------------------------------------------------------
    task golden_run(int unsigned seed, int unsigned rounds, int unsigned tail, output bit ok);
      int unsigned eng_run[2];
      rec_next.delete();
      rec_pins.delete();
      rec_phase.delete();
      rec_engage_qualified.delete();
      rec_coil.delete();
      cmn_upset_clear(pop.full_set);
      env = new(pins, bus, $sformatf("upset workload seed %0d", seed));
      env.allow_resets = 1'b0;
      process::self().srandom(seed);
      env.power_on();
      env.run(20);
      eng_run   = '{0, 0};
      recording = 1'b1;
      rec_len   = 0;
      fork
        begin : recorder
          while (recording) begin
            @(posedge pins.clk_i);
            // The samples of this edge (applied after the edge before).
            for (int ch = 0; ch < 2; ch++) begin
              bit level;
              level = (ch == 0) ? pins.cmd_a : pins.cmd_b;
              eng_run[ch] = level ? 0 : eng_run[ch] + 1;
            end
            #2;
            rec_next.push_back(sample_next());
            rec_pins.push_back(sample_pins());
            rec_phase.push_back(phase_now());
            rec_engage_qualified.push_back(eng_run[0] >= F_C + 3 || eng_run[1] >= F_C + 3);
            rec_coil.push_back(env.coil.clone());
            cmn_upset_record(pop.full_set, rec_len);
            rec_len++;
          end
        end
      join_none
      env.test_random(rounds);
      env.run(tail);
      recording = 1'b0;
      @(posedge pins.clk_i);
      #3;
      ok = env.report.errors == 0 && env.uncommanded_cycles == 0 && env.unqualified_cycles == 0;
      checks++;
      if (!ok)
        error($sformatf(
              "seed %0d: the upset-free run failed the top bench's checks (%0d errors)",
              seed,
              env.report.errors
              ));
      $display(
          "workload seed %0d: %0d rounds, %0d cycles recorded, %0d responses checked, %0d cycles with both switches on",
          seed, rounds, rec_len, env.rsp_checked, env.both_on_cycles);
    endtask

    // -------------------------------------------------------------------------
    // One upset run: restore recorded cycle p just after an edge, flip, then
    // replay the recorded inputs with the coil model (a copy of the recorded
    // one) on the feedback pins
    // -------------------------------------------------------------------------
    task drive(stim_t s, bit fb_a, bit fb_b);
      pins.cmd_a = s.cmd_a;
      pins.cmd_b = s.cmd_b;
      pins.hb = s.hb;
      pins.fb_a = fb_a;
      pins.fb_b = fb_b;
      bus.req = s.req;
    endtask

    task run_upset(target_t tgt, int p, int window, bit flip, output outcome_e outcome,
                   output int first_miss, output bit control_ok);
      brake_tb_coil_pkg::brake_tb_coil coil;
      pins_t now;
      bit sw_hold[2];
      bit fb_new[2];
      int bit_before;
      int last;
      outcome = OUT_MASKED;
      first_miss = -1;
      last_converged = 1'b1;
      control_ok = 1'b1;
      last = (p + window < rec_len) ? p + window : rec_len - 1;
      @(posedge pins.clk_i);
      #1;
      cmn_upset_restore(pop.full_set, p);
      drive(rec_next[p], rec_next[p].fb_a, rec_next[p].fb_b);
      coil = rec_coil[p].clone();
      if (flip) begin
        bit_before = cmn_upset_bit(tgt.var_id, tgt.bit_index);
        cmn_upset_flip(tgt.var_id, tgt.bit_index);
        checks++;
        if (cmn_upset_bit(tgt.var_id, tgt.bit_index) == bit_before) begin
          error($sformatf(
                "upset of %s bit %0d in cycle %0d could not be applied", tgt.name, tgt.bit_index, p
                ));
        end
      end
      #1;
      for (int q = p; q <= last; q++) begin
        if (q > p) begin
          @(posedge pins.clk_i);
          #1;
          // The workload changed the coil's faults between two edges: the
          // replay's coil takes the same change.
          if (q >= 2) begin
            follow_coil(coil.sw_a, rec_coil[q-2].sw_a, rec_coil[q-1].sw_a);
            follow_coil(coil.sw_b, rec_coil[q-2].sw_b, rec_coil[q-1].sw_b);
          end
          coil.step(sw_hold[0], sw_hold[1], fb_new[0], fb_new[1]);
          drive(rec_next[q], fb_new[0], fb_new[1]);
          #1;
        end
        now = sample_pins();
        sw_hold[0] = now.sw_a;
        sw_hold[1] = now.sw_b;
        // The cycle after edge q: both on while a command was at engage at
        // each of the last F_c + 3 edges (q back to q - 2 - F_c).
        if (now.sw_a === 1'b1 && now.sw_b === 1'b1 && rec_engage_qualified[q]) begin
          miss_cycles++;
          if (first_miss < 0) first_miss = q;
          outcome = OUT_MISS;
        end
        if (!flip) begin
          int diff;
          diff = cmn_upset_first_diff(pop.full_set, q);
          if ((now !== rec_pins[q] || diff >= 0) && control_ok) begin
            control_ok = 1'b0;
            $display("control: replay of cycle %0d left the recording at edge %0d (%s)", p, q,
                     diff >= 0 ? pop.full_names[diff] : "pins");
          end
        end else if (outcome != OUT_MISS && now !== rec_pins[q]) begin
          if (now.fault === 1'b1 && rec_pins[q].fault === 1'b0) outcome = OUT_FLAGGED;
          else if (outcome != OUT_FLAGGED) begin
            if ((now.sw_a !== rec_pins[q].sw_a && now.sw_a !== 1'b0) ||
                (now.sw_b !== rec_pins[q].sw_b && now.sw_b !== 1'b0) ||
                now.fault !== rec_pins[q].fault)
              outcome = OUT_OTHER;
            else if (outcome == OUT_MASKED) outcome = OUT_SW_OFF;
          end
        end
        if (flip && q == last) begin
          int diff;
          diff = cmn_upset_first_diff(pop.full_set, q);
          last_converged = diff < 0 && coil_equal(coil, rec_coil[q]);
          last_diff_name = (diff >= 0) ? pop.full_names[diff] : "(coil model)";
        end
        // Back on the recording: nothing further can differ.
        if (flip && (q - p) % CONVERGE_STRIDE == CONVERGE_STRIDE - 1) begin
          if (cmn_upset_first_diff(pop.full_set, q) < 0 && coil_equal(coil, rec_coil[q])) break;
        end
      end
    endtask

    // A change of a switch's fault setting from one recorded edge to the
    // next that its own step did not make (an armed fault taking effect at
    // a turn-on) came from the workload; it is applied to the replay.
    function void follow_coil(brake_tb_coil_pkg::brake_tb_switch sw,
                              brake_tb_coil_pkg::brake_tb_switch rec_was,
                              brake_tb_coil_pkg::brake_tb_switch rec_now);
      bit own_step;
      own_step = rec_was.armed_valid && !rec_now.armed_valid && rec_now.fault == rec_was.armed &&
          rec_now.armed == rec_was.armed && rec_now.delay == rec_was.delay &&
          rec_now.chatter_len == rec_was.chatter_len;
      if (own_step) return;
      if (rec_now.fault != rec_was.fault || rec_now.armed != rec_was.armed ||
          rec_now.armed_valid != rec_was.armed_valid || rec_now.delay != rec_was.delay ||
          rec_now.chatter_len != rec_was.chatter_len) begin
        sw.fault = rec_now.fault;
        sw.armed = rec_now.armed;
        sw.armed_valid = rec_now.armed_valid;
        sw.delay = rec_now.delay;
        sw.chatter_len = rec_now.chatter_len;
      end
    endfunction

    function bit coil_equal(brake_tb_coil_pkg::brake_tb_coil a, brake_tb_coil_pkg::brake_tb_coil b);
      return a.current == b.current && a.sw_a.conduct_hist == b.sw_a.conduct_hist &&
          a.sw_b.conduct_hist == b.sw_b.conduct_hist && a.sw_a.fault == b.sw_a.fault &&
          a.sw_b.fault == b.sw_b.fault && a.lifted == b.lifted && a.sw_a.noise == b.sw_a.noise &&
        a.sw_b.noise == b.sw_b.noise;
    endfunction

    // -------------------------------------------------------------------------
    // Campaign: every flop bit at +points= workload points of different
    // phases, drawn on the seed. The timed parts are short tasks; the rest
    // are functions (the simulator compiles long timed tasks slowly).
    // -------------------------------------------------------------------------
    string flop_path;
    int unsigned seed;
    int unsigned rounds;
    int unsigned points;
    int window;
    int by_phase[NUM_PHASES][$];
    int misses_listed;

    function bit setup();
      errors = 0;
      checks = 0;
      miss_cycles = 0;
      draws = 0;
      not_converged = 0;
      foreach (not_converged_by[i]) not_converged_by[i] = 0;
      misses_listed = 0;
      foreach (outcome_count[i]) outcome_count[i] = 0;
      foreach (outcome_by_phase[i, j]) outcome_by_phase[i][j] = 0;
      pins.rst_n = 1'b1;
      pins.cmd_a = 1'b0;
      pins.cmd_b = 1'b0;
      pins.hb = 1'b0;
      pins.fb_a = 1'b0;
      pins.fb_b = 1'b0;
      bus.req = '0;
      if (!$value$plusargs("population=%s", flop_path)) flop_path = "flops.txt";
      if (flop_path[0] != "/") flop_path = {cmn_upset_exe_dir(), "/", flop_path};
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 14;
      if (!$value$plusargs("points=%d", points)) points = 3;
      if (!$value$plusargs("window=%d", window)) window = 1500;
      $display(
          "brake upset campaign: flop list %s, workload seed %0d, %0d rounds, %0d points a bit",
          flop_path, seed, rounds, points);
      pop = new(DUT_SCOPE);
      pop.load(flop_path);
      foreach (pop.problems[i]) error(pop.problems[i]);
      pop.report();
      return errors == 0 && pop.targets.size() > 0;
    endfunction

    function void sort_phases();
      for (int c = 0; c + window / 4 < rec_len; c++) by_phase[rec_phase[c]].push_back(c);
      for (int ph = 0; ph < NUM_PHASES; ph++) begin
        $display("  phase %-16s %6d cycles recorded", phase_name(phase_e'(ph)),
                 by_phase[ph].size());
        expect_true(by_phase[ph].size() > 0, $sformatf(
                    "no recorded cycle in phase %s", phase_name(phase_e'(ph))));
      end
    endfunction

    // The workload points of one flop bit: distinct phases, random cycles.
    function void pick_points(output int ph_list[$], output int p_list[$]);
      int phases[$];
      ph_list.delete();
      p_list.delete();
      for (int ph = 0; ph < NUM_PHASES; ph++) if (by_phase[ph].size() > 0) phases.push_back(ph);
      phases.shuffle();
      for (int k = 0; k < int'(points); k++) begin
        int ph;
        ph = phases[k%phases.size()];
        ph_list.push_back(ph);
        p_list.push_back(by_phase[ph][$urandom_range(by_phase[ph].size()-1, 0)]);
      end
    endfunction

    function void tally(target_t tgt, int ph, int p, outcome_e outcome, int first_miss);
      draws++;
      if (!last_converged) begin
        not_converged++;
        not_converged_by[outcome]++;
        if (outcome == OUT_MASKED) begin
          if (latent_var.exists(last_diff_name)) latent_var[last_diff_name]++;
          else latent_var[last_diff_name] = 1;
        end
      end
      outcome_count[outcome]++;
      outcome_by_phase[ph][outcome]++;
      if (outcome == OUT_MISS) begin
        misses_listed++;
        $display(
            "MISS %s bit %0d upset after edge %0d (%s): both switches on with a command at engage from edge %0d",
            tgt.name, tgt.bit_index, p, phase_name(phase_e'(ph)), first_miss);
      end
      if ($test$plusargs("verbose"))
        $display(
            "upset %s bit %0d edge %0d (%s): %s",
            tgt.name,
            tgt.bit_index,
            p,
            phase_name(
                phase_e'(ph)
            ),
            outcome_name(
                outcome
            )
        );
    endfunction

    function void finish();
      $display("outcomes of %0d upsets (%0d flop bits x %0d workload points):", draws,
               pop.targets.size(), points);
      for (int o = 0; o < NUM_OUTCOMES; o++)
      $display("  %-36s %6d", outcome_name(outcome_e'(o)), outcome_count[o]);
      $display("  by phase (masked / flagged / switch off / other / miss):");
      for (int ph = 0; ph < NUM_PHASES; ph++)
      $display(
          "  %-14s %5d %5d %5d %5d %5d",
          phase_name(
              phase_e'(ph)
          ),
          outcome_by_phase[ph][0],
          outcome_by_phase[ph][1],
          outcome_by_phase[ph][2],
          outcome_by_phase[ph][3],
          outcome_by_phase[ph][4]
      );
      $display(
          "TARGET brake upsets energizing the coil uncommanded: %0d of %0d (required 0) (make test, bench brake_upset)",
          outcome_count[OUT_MISS], draws);
      $display(
          "TARGET brake upsets masked %0d, flagged (fault latched) %0d, only a switch off %0d, other %0d, of %0d (informative) (make test, bench brake_upset)",
          outcome_count[OUT_MASKED], outcome_count[OUT_FLAGGED], outcome_count[OUT_SW_OFF],
          outcome_count[OUT_OTHER], draws);
      $display(
          "upset runs still off the recording at the end of their %0d-cycle window: %0d of %0d (their later effect is not observed)",
          window, not_converged, draws);
      $display("  of them masked %0d, flagged %0d, only a switch off %0d, other %0d, miss %0d",
               not_converged_by[OUT_MASKED], not_converged_by[OUT_FLAGGED],
               not_converged_by[OUT_SW_OFF], not_converged_by[OUT_OTHER],
               not_converged_by[OUT_MISS]);
      begin
        string key;
        if (latent_var.first(key) != 0) begin
          do $display("  masked, still different at the end: %-40s %5d", key, latent_var[key]);
              while (latent_var.next(key) != 0);
        end
      end
      expect_true(outcome_count[OUT_MISS] == 0, $sformatf(
                  "%0d upsets energized the coil uncommanded (%0d cycles)",
                  outcome_count[OUT_MISS],
                  miss_cycles
                  ));
      expect_true(misses_listed == outcome_count[OUT_MISS], "a miss was not listed");
      expect_true(draws >= int'(REQUIRED_DRAWS), $sformatf(
                  "%0d draws, at least %0d required", draws, REQUIRED_DRAWS));
      expect_true(draws == pop.targets.size() * points, "not every flop bit was drawn");
      if (errors == 0) begin
        $display("TEST PASSED: %0d checks, %0d upsets", checks, draws);
        $finish;
      end else begin
        $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
        $fatal(1, "upset campaign failed");
      end
    endfunction

    task control_runs(bit ok);
      outcome_e outcome;
      int first_miss;
      bit control_ok;
      for (int i = 0; i < 3 && ok; i++) begin
        int p;
        p = $urandom_range(rec_len - window / 2, 0);
        run_upset(pop.targets[0], p, window / 2, 1'b0, outcome, first_miss, control_ok);
        expect_true(control_ok && outcome == OUT_MASKED, $sformatf(
                    "a restore of cycle %0d without a flip left the recording", p));
        $display("control: restore of cycle %0d without a flip matched for %0d cycles: %s", p,
                 window / 2, control_ok ? "yes" : "NO");
      end
    endtask

    task draw_all();
      outcome_e outcome;
      int first_miss;
      bit control_ok;
      int ph_list[$];
      int p_list[$];
      foreach (pop.targets[t]) begin
        pick_points(ph_list, p_list);
        foreach (p_list[k]) begin
          run_upset(pop.targets[t], p_list[k], window, 1'b1, outcome, first_miss, control_ok);
          tally(pop.targets[t], ph_list[k], p_list[k], outcome, first_miss);
        end
      end
    endtask

    task main();
      bit ok;
      if (!setup()) begin
        $display("TEST FAILED: %0d errors before the first upset", errors);
        $fatal(1, "upset campaign failed");
      end
      // Power-on assertions stand down as in the top bench.
      $assertoff;
      fork
        begin
          @(posedge pins.clk_i);
          #1;
          $asserton;
        end
      join_none
      golden_run(seed, rounds, 300, ok);
      // Upsets break the RTL's invariants on purpose: its assertions stand
      // down for the upset runs.
      $assertoff;
      sort_phases();
      // Control: restores without a flip follow the recording to the end.
      control_runs(ok);
      if (ok && errors == 0) draw_all();
      finish();
    endtask
  endclass

endpackage
