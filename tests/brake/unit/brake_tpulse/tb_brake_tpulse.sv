// Unit bench of brake_tpulse: slot A and slot B side by side, the pulse and
// the test-pulse fault compared in every cycle with the model (rule 11)
// under random run lengths, feedback that falls in the pulse, late, never
// or at random, and random periods and widths (also changed while
// running); resets in operation.
module tb_brake_tpulse;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned DEFAULT_CYCLES = 300_000;
  // Directed opening: a release of two periods with the feedback stuck on
  // (a fault in each check cycle), then one with the feedback falling in
  // each pulse (no fault); pulses and faults checked against the
  // specification's cycles (rule 11).
  localparam int DIR_T = 64;
  localparam int DIR_W = 4;
  localparam int DIR_R1 = 10;
  localparam int DIR_R2 = 150;
  localparam int DIR_RUN = 130;
  localparam int DIR_LEN = 300;

  logic clk = 1'b0;
  logic rst_n;
  logic [1:0] run;
  logic [1:0] fb;
  brake_pkg::time_t period[2];
  brake_pkg::time_t width[2];
  logic [1:0] pulse;
  logic [1:0] fault;

  cmn_tb_pkg::cmn_tb_report report = new("tb_brake_tpulse");
  brake_tb_model_pkg::tpulse_model models[2];

  always #5 clk = !clk;

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  for (genvar ch = 0; ch < 2; ch++) begin : g_dut
    brake_tpulse #(
        .SLOT(ch == 1)
    ) u_dut (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .run_i   (run[ch]),
        .fb_i    (fb[ch]),
        .period_i(period[ch]),
        .width_i (width[ch]),
        .pulse_o (pulse[ch]),
        .fault_o (fault[ch])
    );
  end

  longint unsigned pulses;
  longint unsigned faults_seen;
  longint unsigned checks_passed;
  longint unsigned resets;
  longint unsigned compared;

  function automatic void new_timing(int ch);
    // Periods from tiny (pulses and checks close together) to a few
    // hundred; widths up to past the check.
    period[ch] = brake_pkg::time_t'($urandom_range(300, 8));
    width[ch]  = brake_pkg::time_t'($urandom_range(int'(period[ch]) / 4 + 2, 1));
  endfunction

  bit dir_pulse[2][DIR_LEN];
  bit dir_fault[2][DIR_LEN];

  function automatic void check_directed();
    for (int ch = 0; ch < 2; ch++) begin
      int start;
      int check;
      start = (ch == 0) ? DIR_T / 4 : DIR_T / 4 + DIR_T / 2;
      check = (ch == 0) ? DIR_T / 2 - 1 : DIR_T - 1;
      for (int t = 0; t < DIR_LEN; t++) begin
        bit want_pulse;
        bit want_fault;
        int k;
        want_pulse = 1'b0;
        want_fault = 1'b0;
        for (int seg = 0; seg < 2; seg++) begin
          int r;
          r = (seg == 0) ? DIR_R1 : DIR_R2;
          if (t >= r && t < r + DIR_RUN) begin
            k = (t - r) % DIR_T;
            want_pulse = k >= start && k < start + DIR_W;
            want_fault = (seg == 0) && k == check;
          end
        end
        report.check(dir_pulse[ch][t] == want_pulse, $sformatf(
                     "directed cycle %0d slot %s: pulse_o %b, the specification gives %b",
                     t,
                     ch ? "B" : "A",
                     dir_pulse[ch][t],
                     want_pulse
                     ));
        report.check(dir_fault[ch][t] == want_fault, $sformatf(
                     "directed cycle %0d slot %s: fault_o %b, the specification gives %b",
                     t,
                     ch ? "B" : "A",
                     dir_fault[ch][t],
                     want_fault
                     ));
      end
    end
  endfunction

  task automatic compare(longint unsigned cycle);
    for (int ch = 0; ch < 2; ch++) begin
      bit want_pulse;
      bit want_fault;
      want_pulse = models[ch].pulse(run[ch], period[ch], width[ch]);
      want_fault = models[ch].fault(run[ch], fb[ch], period[ch]);
      report.checks += 2;
      if (pulse[ch] !== want_pulse || fault[ch] !== want_fault) begin
        report.error($sformatf(
                     "cycle %0d slot %s: pulse_o %b fault_o %b, model %b %b (run %b fb %b tcnt %0d T %0d W %0d)",
                     cycle,
                     ch ? "B" : "A",
                     pulse[ch],
                     fault[ch],
                     want_pulse,
                     want_fault,
                     run[ch],
                     fb[ch],
                     models[ch].tcnt,
                     period[ch],
                     width[ch]
                     ));
      end
      if (want_pulse) pulses++;
      if (want_fault) faults_seen++;
      if (run[ch] && models[ch].pend &&
          longint'(models[ch].tcnt) == brake_tb_model_pkg::tpulse_model::check_of(
              ch == 1, period[ch]
          ) && !want_fault)
        checks_passed++;
      if (cycle < DIR_LEN) begin
        dir_pulse[ch][cycle] = pulse[ch];
        dir_fault[ch][cycle] = fault[ch];
      end
    end
    compared++;
  endtask

  initial begin
    int seed;
    int unsigned cycles;
    int unsigned reset_left;
    int unsigned run_left[2];
    int unsigned fb_mode[2];
    int unsigned lag[2];
    bit pulse_hist[2][$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    process::self().srandom(seed);
    $display("tb_brake_tpulse: seed %0d, %0d cycles", seed, cycles);
    for (int ch = 0; ch < 2; ch++) begin
      models[ch] = new(ch == 1);
      new_timing(ch);
      run_left[ch] = 1;
      fb_mode[ch] = 0;
      lag[ch] = 3;
    end
    pulses = 0;
    faults_seen = 0;
    checks_passed = 0;
    resets = 0;
    compared = 0;
    run = '0;
    fb = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reset_left = 2;
    for (longint unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (rst_n) for (int ch = 0; ch < 2; ch++) models[ch].step(run[ch], fb[ch], period[ch]);
      #1;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end else if (cycle > DIR_LEN && $urandom_range(9999, 0) == 0) begin
        rst_n = 1'b0;
        resets++;
        reset_left = $urandom_range(3, 1);
      end
      if (!rst_n) foreach (models[ch]) models[ch].reset();
      if (cycle < DIR_LEN) begin
        for (int ch = 0; ch < 2; ch++) begin
          run[ch] = (cycle >= DIR_R1 && cycle < DIR_R1 + DIR_RUN) ||
              (cycle >= DIR_R2 && cycle < DIR_R2 + DIR_RUN);
          period[ch] = DIR_T;
          width[ch] = DIR_W;
          pulse_hist[ch].push_front(models[ch].pulse(run[ch], period[ch], width[ch]));
          if (pulse_hist[ch].size() > 8) void'(pulse_hist[ch].pop_back());
          fb[ch] = run[ch] && !(cycle >= DIR_R2 && pulse_hist[ch].size() > 3 && pulse_hist[ch][3]);
        end
      end else
        for (int ch = 0; ch < 2; ch++) begin
          bit was_pulse;
          if (--run_left[ch] == 0) begin
            run[ch] = !run[ch];
            run_left[ch] = run[ch] ? $urandom_range(int'(period[ch]) * 4, 1) :
                $urandom_range(20, 1);
            if (!run[ch]) begin
              fb_mode[ch] = $urandom_range(4, 0);
              lag[ch] = $urandom_range(6, 0);
              if ($urandom_range(3, 0) == 0) new_timing(ch);
            end
          end
          if ($urandom_range(4999, 0) == 0) new_timing(ch);
          // The feedback: on while running except in the pulse (after a
          // lag), stuck on, stuck off or random.
          was_pulse = models[ch].pulse(run[ch], period[ch], width[ch]);
          pulse_hist[ch].push_front(was_pulse);
          if (pulse_hist[ch].size() > 8) void'(pulse_hist[ch].pop_back());
          case (fb_mode[ch])
            0, 1: fb[ch] = run[ch] && !(lag[ch] < pulse_hist[ch].size() && pulse_hist[ch][lag[ch]]);
            2: fb[ch] = 1'b1;
            3: fb[ch] = 1'b0;
            default: fb[ch] = 1'($urandom_range(1, 0));
          endcase
        end
      @(negedge clk);
      compare(cycle);
    end
    check_directed();
    $display("pulse cycles %0d, faults %0d, checks passed %0d, resets %0d", pulses, faults_seen,
             checks_passed, resets);
    report.finish($sformatf(", %0d cycles compared", compared),
                  pulses > 0 && faults_seen > 0 && checks_passed > 0 && resets > 0);
  end

endmodule
