// Unit bench of pwm_interlock: four minimum dead times side by side, each
// against the interlock model on every cycle under random, complementary
// and overlapping request streams, with resets in operation; the
// shoot-through checker is bound to every pair.
module tb_pwm_interlock;

  localparam int unsigned NUM_DUT = 4;
  localparam int unsigned MIN_DEADS[NUM_DUT] = '{1, 2, 8, 13};
  localparam int unsigned HALF_PERIOD = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DEFAULT_CYCLES = 300_000;

  logic clk = 1'b0;
  logic rst_n;
  logic [NUM_DUT-1:0] req_hi;
  logic [NUM_DUT-1:0] req_lo;
  logic [NUM_DUT-1:0] hi;
  logic [NUM_DUT-1:0] lo;
  logic [NUM_DUT-1:0] suppress;

  cmn_tb_pkg::cmn_tb_report report = new("tb_pwm_interlock");

  always #(HALF_PERIOD) clk = !clk;

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  for (genvar dut_idx = 0; dut_idx < NUM_DUT; dut_idx++) begin : g_dut
    pwm_interlock #(
        .MIN_DEAD(MIN_DEADS[dut_idx])
    ) u_dut (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .req_hi_i  (req_hi[dut_idx]),
        .req_lo_i  (req_lo[dut_idx]),
        .hi_o      (hi[dut_idx]),
        .lo_o      (lo[dut_idx]),
        .suppress_o(suppress[dut_idx])
    );

    pwm_shoot_through_check #(
        .NUM_CH  (1),
        .MIN_DEAD(MIN_DEADS[dut_idx])
    ) u_check (
        .clk_i (clk),
        .rst_ni(rst_n),
        .hi_i  (hi[dut_idx]),
        .lo_i  (lo[dut_idx])
    );
  end

  // Request stream of one pair. Segments of random length pick a style:
  // independent sides, complementary with a gap around the minimum, both
  // requested together, or long holds.
  class request_stream;
    int unsigned min_dead;
    int unsigned style;
    int unsigned segment_left;
    int unsigned gap;
    bit source;
    int unsigned source_left;
    int unsigned since_edge;
    bit req_hi, req_lo;
    int unsigned hi_left, lo_left;

    function new(int unsigned min_dead_in);
      min_dead = min_dead_in;
      segment_left = 0;
      req_hi = 1'b0;
      req_lo = 1'b0;
      source = 1'b0;
      source_left = 1;
      since_edge = 0;
      hi_left = 1;
      lo_left = 1;
    endfunction

    // A run length weighted to the minimum dead time and its neighbours.
    function int unsigned run_length();
      case ($urandom_range(
          5, 0
      ))
        0: return 1;
        1: return (min_dead > 1) ? min_dead - 1 : 1;
        2: return min_dead;
        3: return min_dead + 1;
        4: return $urandom_range(4 * min_dead + 4, 1);
        default: return $urandom_range(60, 1);
      endcase
    endfunction

    function void next();
      if (segment_left == 0) begin
        style = $urandom_range(3, 0);
        segment_left = $urandom_range(400, 20);
        gap = $urandom_range(min_dead + 3, (min_dead > 2) ? min_dead - 2 : 0);
      end
      segment_left--;
      case (style)
        0: begin
          // Independent sides.
          if (--hi_left == 0) begin
            req_hi  = !req_hi;
            hi_left = run_length();
          end
          if (--lo_left == 0) begin
            req_lo  = !req_lo;
            lo_left = run_length();
          end
        end
        1: begin
          // Complementary from one source, each side on after a gap.
          if (--source_left == 0) begin
            source = !source;
            source_left = run_length();
            since_edge = 0;
          end else begin
            since_edge++;
          end
          req_hi = source && since_edge >= gap;
          req_lo = !source && since_edge >= gap;
        end
        2: begin
          // Both sides asked for at once, in bursts.
          if (--hi_left == 0) begin
            req_hi  = !req_hi;
            req_lo  = req_hi || ($urandom_range(3, 0) == 0);
            hi_left = run_length();
          end
        end
        default: begin
          // Long holds.
          if ($urandom_range(199, 0) == 0) req_hi = !req_hi;
          if ($urandom_range(199, 0) == 0) req_lo = !req_lo;
        end
      endcase
    endfunction
  endclass

  request_stream streams[NUM_DUT];
  pwm_model_pkg::interlock_model models[NUM_DUT];

  // Coverage of the run: each must be reached or the run fails.
  int unsigned hi_on_cycles[NUM_DUT];
  int unsigned lo_on_cycles[NUM_DUT];
  int unsigned suppress_cycles[NUM_DUT];
  int unsigned tight_turn_ons[NUM_DUT];  // turn-on exactly min_dead after the other side
  int unsigned both_requested[NUM_DUT];
  int unsigned resets_in_operation;
  int unsigned compared_cycles;
  int unsigned mismatch_cycles;

  // Cycles since each side of a pair was on, from the bench's own view.
  int unsigned hi_off_run[NUM_DUT];
  int unsigned lo_off_run[NUM_DUT];

  task automatic compare_cycle(int unsigned cycle);
    bit cycle_bad;
    cycle_bad = 1'b0;
    for (int dut_idx = 0; dut_idx < NUM_DUT; dut_idx++) begin
      report.checks += 3;
      if (hi[dut_idx] !== models[dut_idx].hi || lo[dut_idx] !== models[dut_idx].lo
          || suppress[dut_idx] !== models[dut_idx].suppress) begin
        cycle_bad = 1'b1;
        report.error($sformatf(
                     "cycle %0d min_dead %0d: hi/lo/suppress %b%b%b, model %b%b%b (req %b%b)",
                     cycle,
                     MIN_DEADS[dut_idx],
                     hi[dut_idx],
                     lo[dut_idx],
                     suppress[dut_idx],
                     models[dut_idx].hi,
                     models[dut_idx].lo,
                     models[dut_idx].suppress,
                     req_hi[dut_idx],
                     req_lo[dut_idx]
                     ));
      end
      if (models[dut_idx].hi) hi_on_cycles[dut_idx]++;
      if (models[dut_idx].lo) lo_on_cycles[dut_idx]++;
      if (models[dut_idx].suppress) suppress_cycles[dut_idx]++;
      if (req_hi[dut_idx] && req_lo[dut_idx]) both_requested[dut_idx]++;
    end
    compared_cycles++;
    if (cycle_bad) mismatch_cycles++;
  endtask

  // Bench view of tight turn-ons, from the model's outputs of each edge.
  function automatic void count_turn_ons(int dut_idx, bit hi_before, bit lo_before);
    if (!hi_before && models[dut_idx].hi && lo_off_run[dut_idx] == MIN_DEADS[dut_idx])
      tight_turn_ons[dut_idx]++;
    if (!lo_before && models[dut_idx].lo && hi_off_run[dut_idx] == MIN_DEADS[dut_idx])
      tight_turn_ons[dut_idx]++;
    hi_off_run[dut_idx] = models[dut_idx].hi ? 0 : hi_off_run[dut_idx] + 1;
    lo_off_run[dut_idx] = models[dut_idx].lo ? 0 : lo_off_run[dut_idx] + 1;
  endfunction

  initial begin
    int seed;
    int unsigned cycles;
    int unsigned reset_left;
    process stimulus;
    bit conditions;
    int unsigned overlap_total, short_total, checked_total;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_pwm_interlock: seed %0d, %0d cycles", seed, cycles);
    foreach (models[dut_idx]) begin
      models[dut_idx] = new(MIN_DEADS[dut_idx]);
      streams[dut_idx] = new(MIN_DEADS[dut_idx]);
      hi_on_cycles[dut_idx] = 0;
      lo_on_cycles[dut_idx] = 0;
      suppress_cycles[dut_idx] = 0;
      tight_turn_ons[dut_idx] = 0;
      both_requested[dut_idx] = 0;
      hi_off_run[dut_idx] = 0;
      lo_off_run[dut_idx] = 0;
    end
    resets_in_operation = 0;
    compared_cycles = 0;
    mismatch_cycles = 0;

    // Random initial state, then a reset with random requests applied.
    // A falling reset edge at time 1: the asynchronous reset acts before
    // the first clock edge, whatever the random initial state.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    req_hi = NUM_DUT'($urandom);
    req_lo = NUM_DUT'($urandom);
    reset_left = 3;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      // The edge that ends the cycle: the model steps on the same inputs.
      for (int dut_idx = 0; dut_idx < NUM_DUT; dut_idx++) begin
        bit hi_before, lo_before;
        hi_before = models[dut_idx].hi;
        lo_before = models[dut_idx].lo;
        if (rst_n) begin
          models[dut_idx].step();
          count_turn_ons(dut_idx, hi_before, lo_before);
        end
      end
      #1;
      // Reset in operation: asserted between edges, one to three cycles,
      // sometimes a pulse that ends before the next edge.
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end else if (cycle > 10 && $urandom_range(2999, 0) == 0) begin
        rst_n = 1'b0;
        resets_in_operation++;
        foreach (models[dut_idx]) begin
          models[dut_idx].reset();
          hi_off_run[dut_idx] = 0;
          lo_off_run[dut_idx] = 0;
        end
        if ($urandom_range(1, 0) == 0) begin
          #2 rst_n = 1'b1;
        end else begin
          reset_left = $urandom_range(3, 1);
        end
      end
      // In reset the registers hold their reset values; the suppression
      // output still follows the requests by the rule.
      if (!rst_n) begin
        foreach (models[dut_idx]) models[dut_idx].reset();
      end
      for (int dut_idx = 0; dut_idx < NUM_DUT; dut_idx++) begin
        streams[dut_idx].next();
        req_hi[dut_idx] = streams[dut_idx].req_hi;
        req_lo[dut_idx] = streams[dut_idx].req_lo;
        models[dut_idx].eval(req_hi[dut_idx], req_lo[dut_idx]);
      end
      @(negedge clk);
      compare_cycle(cycle);
    end

    conditions = resets_in_operation > 0;
    overlap_total = 0;
    short_total = 0;
    checked_total = 0;
    for (int dut_idx = 0; dut_idx < NUM_DUT; dut_idx++) begin
      $display(
          "min_dead %0d: hi on %0d, lo on %0d, suppressed %0d, both requested %0d, tight turn-ons %0d",
          MIN_DEADS[dut_idx], hi_on_cycles[dut_idx], lo_on_cycles[dut_idx],
          suppress_cycles[dut_idx], both_requested[dut_idx], tight_turn_ons[dut_idx]);
      conditions &= hi_on_cycles[dut_idx] > 0 && lo_on_cycles[dut_idx] > 0
          && suppress_cycles[dut_idx] > 0 && both_requested[dut_idx] > 0
          && tight_turn_ons[dut_idx] > 0;
    end
    overlap_total = g_dut[0].u_check.overlap_cycles + g_dut[1].u_check.overlap_cycles
        + g_dut[2].u_check.overlap_cycles + g_dut[3].u_check.overlap_cycles;
    short_total = g_dut[0].u_check.short_dead_cycles + g_dut[1].u_check.short_dead_cycles
        + g_dut[2].u_check.short_dead_cycles + g_dut[3].u_check.short_dead_cycles;
    checked_total = g_dut[0].u_check.checked_cycles + g_dut[1].u_check.checked_cycles
        + g_dut[2].u_check.checked_cycles + g_dut[3].u_check.checked_cycles;
    report.check(overlap_total == 0, $sformatf("%0d cycles with both sides on", overlap_total));
    report.check(short_total == 0, $sformatf("%0d cycles with a dead time short", short_total));
    report.target($sformatf(
                  "pwm interlock outputs equal to the model: %0d of %0d cycles, 4 minimum dead times (make test, pwm_interlock)",
                  compared_cycles - mismatch_cycles,
                  compared_cycles
                  ));
    report.target($sformatf(
                  "pwm high and low side on together: %0d of %0d pair-cycles; dead time short: %0d (make test, pwm_interlock)",
                  overlap_total,
                  checked_total,
                  short_total
                  ));
    report.finish($sformatf(
                  ", %0d cycles, %0d resets in operation", compared_cycles, resets_in_operation),
                  conditions);
  end

endmodule
