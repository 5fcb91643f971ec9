// Unit bench of brake_seq: channel A (no chop) and channel B (hold chop)
// side by side, every output compared in every cycle with the sequencer
// model (rule 5) under random release, kill and test-pulse inputs and
// random timings, also changed while running; resets in operation.
module tb_brake_seq;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DEFAULT_CYCLES = 200_000;
  // Directed opening: one release from cycle DIR_R to DIR_E - 1 with fixed
  // timings, the switch, chop and stable outputs checked against the
  // specification's figures (rules 6 to 9), then a kill.
  localparam int DIR_R = 10;
  localparam int DIR_E = 300;
  localparam int DIR_KILL = 330;
  localparam int DIR_LEN = 340;
  localparam int DIR_P = 10;
  localparam int DIR_S = 2;
  localparam int DIR_D = 3;

  logic clk = 1'b0;
  logic rst_n;
  logic [1:0] release_in;
  logic [1:0] kill;
  logic [1:0] tp;
  brake_pkg::time_t pullin[2];
  brake_pkg::step_t hold_step[2];
  brake_pkg::duty_t hold_duty[2];
  logic [1:0] sw;
  logic [1:0] chop;
  logic [1:0] stable;
  logic [1:0] run;
  brake_pkg::seq_state_e state[2];

  cmn_tb_pkg::cmn_tb_report report = new("tb_brake_seq");
  brake_tb_model_pkg::seq_model models[2];

  always #5 clk = !clk;

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  for (genvar ch = 0; ch < 2; ch++) begin : g_dut
    brake_seq #(
        .CHOP(ch == 1)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .release_i  (release_in[ch]),
        .kill_i     (kill[ch]),
        .tp_i       (tp[ch]),
        .pullin_i   (pullin[ch]),
        .hold_step_i(hold_step[ch]),
        .hold_duty_i(hold_duty[ch]),
        .sw_o       (sw[ch]),
        .chop_o     (chop[ch]),
        .stable_o   (stable[ch]),
        .run_o      (run[ch]),
        .state_o    (state[ch])
    );
  end

  // Coverage of the run: each must be reached or the run fails.
  longint unsigned holds;
  longint unsigned stables;
  longint unsigned kills_running;
  longint unsigned tps_on;
  longint unsigned resets;
  longint unsigned compared;

  function automatic void new_timing(int ch);
    pullin[ch] = brake_pkg::time_t'($urandom_range(60, 1));
    hold_step[ch] = brake_pkg::step_t'($urandom_range(6, 1));
    hold_duty[ch] = brake_pkg::duty_t'($urandom_range(31, 1));
  endfunction

  // The outputs of the directed opening, per cycle.
  bit dir_sw[2][DIR_LEN];
  bit dir_chop[DIR_LEN];
  bit dir_stable[DIR_LEN];
  int unsigned dir_state[2][DIR_LEN];

  // The specification's figures for the directed release.
  function automatic void check_directed();
    int u;
    bit want_b;
    bit want_stable;
    for (int t = 0; t < DIR_LEN; t++) begin
      bit want_a;
      // On from r + 2 to the cycle the release falls (rule 6, 9); the kill
      // of one cycle turns it off for two cycles, then a new pull-in.
      want_a = (t >= DIR_R + 2 && t <= DIR_E) || (t >= DIR_E + 20 + 2 && t <= DIR_KILL) ||
          (t >= DIR_KILL + 3 && t <= DIR_LEN - 2);
      u = t - (DIR_R + DIR_P + 2);
      want_b = want_a;
      want_stable = 1'b0;
      if (t >= DIR_R + 2 && t <= DIR_E && u >= 0) begin
        want_b = ((u / DIR_S) % 32) < DIR_D;
        want_stable = (u % DIR_S == DIR_S - 1) && ((u / DIR_S) % 32 == DIR_D - 1 ||
                                                   (u / DIR_S) % 32 == 31);
      end
      report.check(
          dir_sw[0][t] == want_a, $sformatf(
          "directed cycle %0d: sw A %b, the specification gives %b", t, dir_sw[0][t], want_a));
      report.check(
          dir_sw[1][t] == want_b, $sformatf(
          "directed cycle %0d: sw B %b, the specification gives %b", t, dir_sw[1][t], want_b));
      report.check(dir_stable[t] == (want_stable && t < DIR_E), $sformatf(
                   "directed cycle %0d: stable B %b, the specification gives %b",
                   t,
                   dir_stable[t],
                   want_stable
                   ));
      report.check(dir_chop[t] == (u >= 0 && t >= DIR_R + 2 && t <= DIR_E), $sformatf(
                   "directed cycle %0d: chop B %b", t, dir_chop[t]));
      if (t >= DIR_R + 1 && t <= DIR_R + DIR_P)
        report.check(
            dir_state[0][t] == brake_tb_model_pkg::ST_PULLIN &&
                         dir_state[1][t] == brake_tb_model_pkg::ST_PULLIN,
            $sformatf("directed cycle %0d: state not PULLIN", t));
      if (t >= DIR_R + DIR_P + 1 && t < DIR_E)
        report.check(
            dir_state[0][t] == brake_tb_model_pkg::ST_HOLD &&
                         dir_state[1][t] == brake_tb_model_pkg::ST_HOLD,
            $sformatf("directed cycle %0d: state not HOLD", t));
    end
  endfunction

  task automatic compare(longint unsigned cycle);
    for (int ch = 0; ch < 2; ch++) begin
      report.checks += 5;
      if (sw[ch] !== models[ch].sw || chop[ch] !== models[ch].chop ||
          stable[ch] !== models[ch].stable || run[ch] !== models[ch].run() ||
          state[ch] !== models[ch].state) begin
        report.error($sformatf(
                     "cycle %0d channel %s: sw/chop/stable/run/state %b%b%b%b/%0d, model %b%b%b%b/%0d",
                     cycle,
                     ch ? "B" : "A",
                     sw[ch],
                     chop[ch],
                     stable[ch],
                     run[ch],
                     state[ch],
                     models[ch].sw,
                     models[ch].chop,
                     models[ch].stable,
                     models[ch].run(),
                     models[ch].state
                     ));
      end
      if (models[ch].state == brake_tb_model_pkg::ST_HOLD) holds++;
      if (models[ch].stable) stables++;
      if (kill[ch] && models[ch].run()) kills_running++;
      if (tp[ch] && models[ch].sw) tps_on++;
      if (cycle < DIR_LEN) begin
        dir_sw[ch][cycle] = sw[ch];
        dir_state[ch][cycle] = state[ch];
      end
    end
    if (cycle < DIR_LEN) begin
      dir_chop[cycle]   = chop[1];
      dir_stable[cycle] = stable[1];
    end
    compared++;
  endtask

  initial begin
    int seed;
    int unsigned cycles;
    int unsigned reset_left;
    int unsigned rel_left[2];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    process::self().srandom(seed);
    $display("tb_brake_seq: seed %0d, %0d cycles", seed, cycles);
    for (int ch = 0; ch < 2; ch++) begin
      models[ch] = new(ch == 1);
      new_timing(ch);
      rel_left[ch] = 1;
    end
    holds = 0;
    stables = 0;
    kills_running = 0;
    tps_on = 0;
    resets = 0;
    compared = 0;
    release_in = '0;
    kill = '0;
    tp = '0;
    // Random initial state, then an asynchronous reset before the first edge.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reset_left = 2;
    for (longint unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      // The edge that ends the cycle: the models step on the same inputs.
      if (rst_n) begin
        for (int ch = 0; ch < 2; ch++)
        models[ch].step(release_in[ch], kill[ch], tp[ch], pullin[ch], hold_step[ch], hold_duty[ch]);
      end
      #1;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end else if (cycle > DIR_LEN && $urandom_range(4999, 0) == 0) begin
        rst_n = 1'b0;
        resets++;
        reset_left = $urandom_range(3, 1);
      end
      if (!rst_n) foreach (models[ch]) models[ch].reset();
      // Inputs of the next cycle: long releases (to reach the hold), rare
      // kills, test pulses, timing changes.
      if (cycle < DIR_LEN) begin
        for (int ch = 0; ch < 2; ch++) begin
          release_in[ch] = (cycle >= DIR_R && cycle < DIR_E) ||
              (cycle >= DIR_E + 20 && cycle < DIR_LEN - 2);
          kill[ch] = (cycle == DIR_KILL);
          tp[ch] = 1'b0;
          pullin[ch] = DIR_P;
          hold_step[ch] = DIR_S;
          hold_duty[ch] = DIR_D;
        end
      end else
        for (int ch = 0; ch < 2; ch++) begin
          if (--rel_left[ch] == 0) begin
            release_in[ch] = !release_in[ch];
            rel_left[ch]   = release_in[ch] ? $urandom_range(1500, 1) : $urandom_range(30, 1);
          end
          kill[ch] = ($urandom_range(999, 0) < 3);
          tp[ch]   = ($urandom_range(99, 0) < 4);
          if ($urandom_range(1999, 0) == 0) new_timing(ch);
        end
      @(negedge clk);
      compare(cycle);
    end
    check_directed();
    $display(
        "holds %0d, stable points %0d, kills while running %0d, test pulses on %0d, resets %0d",
        holds, stables, kills_running, tps_on, resets);
    report.finish($sformatf(", %0d cycles compared", compared),
                  holds > 0 && stables > 0 && kills_running > 0 && tps_on > 0 && resets > 0);
  end

endmodule
