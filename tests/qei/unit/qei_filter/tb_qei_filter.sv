// Unit bench of qei_filter: random levels and pulses around N x P clocks,
// settings changed at random (also while a level is being counted), reset
// in operation; the output is compared every cycle with the model, and the
// filter targets are measured on the design's output directly.
module tb_qei_filter;

  localparam bit RESET_LEVEL = 1'b1;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

  logic clk;
  logic rst_n;
  logic level;
  logic [7:0] presc;
  logic [3:0] depth;
  logic level_out;

  qei_filter #(
      .RESET_LEVEL(RESET_LEVEL)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .level_i(level),
      .presc_i(presc),
      .depth_i(depth),
      .level_o(level_out)
  );

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // From random initial state the first edge applies the reset; the
  // design's assertions judge only the cycles after it.
  initial begin
    $assertoff(0, dut);
    @(posedge clk);
    #1;
    // +dut_assertions_off: the bench's own checks alone (used to measure
    // the bench against deliberate test bugs).
    if (!$test$plusargs("dut_assertions_off")) $asserton(0, dut);
  end

  cmn_tb_pkg::cmn_tb_report report;
  qei_tb_model_pkg::qei_filter_model model;

  // Measured on the design's output: pulses shorter than N x P that passed,
  // levels of at least N x P that did not.
  longint unsigned short_pulses;
  longint unsigned short_passed;
  longint unsigned long_levels;
  longint unsigned long_missed;
  longint unsigned cycles;
  longint unsigned resets;

  // Stimulus state: the run of the present input level away from the
  // design's output, and whether the settings held still through it.
  int unsigned run_len;
  bit run_steady;
  bit dut_out_prev;
  bit in_reset;

  int unsigned num_cycles;

  function automatic int unsigned span();
    return (int'(presc) + 1) * (int'(depth) + 1);
  endfunction

  // A level length drawn around the filter span.
  function automatic int unsigned pick_length();
    int unsigned nominal;
    nominal = span();
    case ($urandom_range(
        0, 9
    ))
      0, 1: return $urandom_range(1, nominal > 1 ? nominal - 1 : 1);
      2: return nominal > 1 ? nominal - 1 : 1;
      3: return nominal;
      4: return nominal + 1;
      5: return nominal + 2;
      6: return $urandom_range(1, 3);
      default: return $urandom_range(nominal, 3 * nominal + 4);
    endcase
  endfunction

  task automatic new_settings();
    // Mostly short spans; sometimes the largest prescaler or depth.
    case ($urandom_range(
        0, 7
    ))
      0: presc = 8'd0;
      1: presc = 8'd255;
      2: presc = 8'($urandom_range(0, 40));
      default: presc = 8'($urandom_range(0, 6));
    endcase
    if (presc > 8'd40) depth = 4'($urandom_range(1, 2));
    else if ($urandom_range(0, 3) == 0) depth = 4'd15;
    else depth = 4'($urandom_range(1, 15));
  endtask

  // Checks of one rising edge: sampled before the design's flops move.
  task automatic check_edge(bit settings_changed, output bit changed);
    report.check_equal($sformatf("cycle %0d level_o", cycles), 64'(level_out), 64'(model.out));
    changed = level_out !== dut_out_prev;
    if (!in_reset && rst_n) begin
      if (!changed && run_steady && !settings_changed && run_len >= span()) begin
        long_missed++;
        report.error(
            $sformatf(
            "cycle %0d: a level of %0d cycles did not pass (N x P = %0d)", cycles, run_len, span()
            ));
      end
      if (changed && run_steady && !settings_changed && run_len >= span()) long_levels++;
      if (changed && run_steady && !settings_changed && run_len < span()) begin
        short_passed++;
        report.error(
            $sformatf(
            "cycle %0d: a level of %0d cycles passed (N x P = %0d)", cycles, run_len, span()));
      end
    end
    dut_out_prev = level_out;
  endtask

  initial begin
    int unsigned seed;
    int unsigned left;
    int unsigned settle_change;
    report = new("qei_filter");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 200000;
    void'($urandom(seed));
    model = new(RESET_LEVEL);
    short_pulses = 0;
    short_passed = 0;
    long_levels = 0;
    long_missed = 0;
    cycles = 0;
    resets = 0;
    rst_n = 1'b0;
    level = RESET_LEVEL;
    presc = 8'd0;
    depth = 4'd1;
    run_len = 0;
    run_steady = 1'b1;
    dut_out_prev = RESET_LEVEL;
    in_reset = 1'b1;
    left = 0;
    settle_change = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    new_settings();
    while (cycles < longint'(num_cycles)) begin
      bit next_level;
      bit settings_changed;
      bit out_changed;
      // Drive the cycle's inputs between edges.
      settings_changed = 1'b0;
      if (left == 0) begin
        level = ~level;
        left  = pick_length();
      end
      left--;
      if ($urandom_range(0, 2999) == 0) begin
        new_settings();
        settings_changed = 1'b1;
      end
      if ($urandom_range(0, 19999) == 0) begin
        // Reset in operation, asynchronous, between edges.
        rst_n = 1'b0;
        resets++;
        model.reset();
        #2;
      end else begin
        rst_n = 1'b1;
      end
      @(posedge clk);
      cycles++;
      check_edge(settings_changed, out_changed);
      // Target bookkeeping on the design's side: the run of the input away
      // from the design's output.
      next_level = level;
      // A new output level starts a new run.
      if (out_changed) begin
        if (run_len > 0 && run_steady && run_len < span()) short_pulses++;
        run_len = 0;
      end
      if (!rst_n) begin
        run_len = 0;
        run_steady = 1'b1;
      end else if (next_level != level_out) begin
        if (run_len == 0) run_steady = 1'b1;
        run_len++;
        if (settings_changed) run_steady = 1'b0;
      end else begin
        if (run_len > 0 && run_steady && run_len < span()) short_pulses++;
        run_len = 0;
        run_steady = 1'b1;
      end
      if (!rst_n) model.reset();
      else model.step(level, presc, depth);
      @(negedge clk);
    end
    // Levels held at least N x P must all have passed: the model says when,
    // the comparison above checks the design did the same in every cycle.
    report.target($sformatf(
                  "qei_filter pulses shorter than N x P passed: %0d of %0d (make test, qei_filter +seed=%0d)",
                  short_passed,
                  short_pulses,
                  seed
                  ));
    report.target($sformatf(
                  "qei_filter levels of N x P or longer missed: %0d of %0d (make test, qei_filter +seed=%0d)",
                  long_missed,
                  long_levels + long_missed,
                  seed
                  ));
    report.finish(
        $sformatf(
        ", %0d cycles, %0d resets in operation, %0d short pulses", cycles, resets, short_pulses),
        short_pulses > 0 && long_levels > 0);
  end

endmodule
