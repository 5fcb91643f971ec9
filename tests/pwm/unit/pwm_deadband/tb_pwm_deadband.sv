// Unit bench of pwm_deadband against the dead-band model on every cycle:
// random action-qualifier outputs with pulse lengths around the delays,
// every polarity and source mode changed at random cycles, delays changed
// while a side is on, resets in operation. In the complementary modes the
// two sides are never on together.
module tb_pwm_deadband;

  localparam int unsigned HALF_PERIOD = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DEFAULT_CYCLES = 300_000;

  logic clk = 1'b0;
  logic rst_n;
  logic aq_a, aq_b, dual, inv, src;
  pwm_pkg::dead_t red, fed;
  logic db_hi, db_lo;

  cmn_tb_pkg::cmn_tb_report report = new("tb_pwm_deadband");
  pwm_model_pkg::deadband_model model = new();

  always #(HALF_PERIOD) clk = !clk;

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  pwm_deadband u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .aq_a_i   (aq_a),
      .aq_b_i   (aq_b),
      .db_dual_i(dual),
      .db_inv_i (inv),
      .db_src_i (src),
      .red_i    (red),
      .fed_i    (fed),
      .db_hi_o  (db_hi),
      .db_lo_o  (db_lo)
  );

  // Coverage of the run: each must be reached or the run fails.
  int unsigned short_pulses_swallowed, exact_turn_ons, lowered_while_on;
  int unsigned mode_cycles[4];  // complementary, inverted, dual, zero delay
  int unsigned complementary_overlaps, compared_cycles, mismatch_cycles;
  int unsigned resets_in_operation;

  // Bench view of the commands, for the coverage counts only.
  int unsigned hi_cmd_run, lo_cmd_run;
  bit hi_cmd_before, lo_cmd_before, hi_on_in_run, lo_on_in_run;
  // Complementary mode in the last two cycles (bit 0 the latest).
  bit [1:0] complementary_before;

  function automatic pwm_pkg::dead_t pick_delay();
    case ($urandom_range(
        7, 0
    ))
      0: return 10'd0;
      1: return 10'd1;
      2: return 10'h3FF;
      3: return 10'($urandom_range(40, 9));
      default: return 10'($urandom_range(8, 2));
    endcase
  endfunction

  // A run length weighted to the delays and their neighbours.
  function automatic int unsigned run_length();
    int unsigned delay;
    delay = ($urandom_range(1, 0) != 0) ? int'(red) : int'(fed);
    case ($urandom_range(
        6, 0
    ))
      0: return 1;
      1: return delay;
      2: return delay + 1;
      3: return delay + 2;
      4: return (delay > 1024) ? 1 : $urandom_range(2 * delay + 4, 1);
      default: return $urandom_range(30, 1);
    endcase
  endfunction

  function automatic bit cmd_hi();
    bit source;
    source = src ? aq_b : aq_a;
    return dual ? aq_a : (inv ? !source : source);
  endfunction

  function automatic bit cmd_lo();
    bit source;
    source = src ? aq_b : aq_a;
    return dual ? aq_b : (inv ? source : !source);
  endfunction

  task automatic compare_cycle(int unsigned cycle);
    report.checks += 2;
    if (db_hi !== model.db_hi() || db_lo !== model.db_lo()) begin
      report.error($sformatf(
                   "cycle %0d: db_hi %b db_lo %b, model %b %b (aq %b%b dual %b inv %b src %b red %0d fed %0d)",
                   cycle,
                   db_hi,
                   db_lo,
                   model.db_hi(),
                   model.db_lo(),
                   aq_a,
                   aq_b,
                   dual,
                   inv,
                   src,
                   red,
                   fed
                   ));
      mismatch_cycles++;
    end
    compared_cycles++;
    // A complementary mode for the two cycles before: a pair left on by the
    // independent mode has had its edge to drop one side.
    if (complementary_before == 2'b11 && db_hi === 1'b1 && db_lo === 1'b1) begin
      complementary_overlaps++;
      report.error($sformatf("cycle %0d: both sides on in a complementary mode", cycle));
    end
  endtask

  // Coverage from the model's side registers after each edge.
  function automatic void count_edges(bit hi_cmd, bit lo_cmd, bit hi_was_on, bit lo_was_on);
    hi_cmd_run = hi_cmd ? hi_cmd_run + 1 : 0;
    lo_cmd_run = lo_cmd ? lo_cmd_run + 1 : 0;
    if (hi_cmd_before && !hi_cmd && !hi_on_in_run) short_pulses_swallowed++;
    if (lo_cmd_before && !lo_cmd && !lo_on_in_run) short_pulses_swallowed++;
    if (!hi_cmd) hi_on_in_run = 1'b0;
    if (!lo_cmd) lo_on_in_run = 1'b0;
    if (model.db_hi()) hi_on_in_run = 1'b1;
    if (model.db_lo()) lo_on_in_run = 1'b1;
    if (!hi_was_on && model.db_hi() && hi_cmd_run > 1) exact_turn_ons++;
    if (!lo_was_on && model.db_lo() && lo_cmd_run > 1) exact_turn_ons++;
    hi_cmd_before = hi_cmd;
    lo_cmd_before = lo_cmd;
  endfunction

  initial begin
    int seed;
    int unsigned cycles;
    int unsigned mode_left, reset_left, a_left, b_left;
    process stimulus;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_pwm_deadband: seed %0d, %0d cycles", seed, cycles);
    {short_pulses_swallowed, exact_turn_ons, lowered_while_on} = '0;
    foreach (mode_cycles[mode_idx]) mode_cycles[mode_idx] = 0;
    {complementary_overlaps, compared_cycles, mismatch_cycles, resets_in_operation} = '0;
    {hi_cmd_run, lo_cmd_run} = '0;
    {hi_cmd_before, lo_cmd_before, hi_on_in_run, lo_on_in_run} = '0;
    complementary_before = '0;

    // A falling reset edge at time 1: the asynchronous reset acts before
    // the first clock edge, whatever the random initial state.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    {aq_a, aq_b, dual, inv, src} = 5'($urandom);
    red = pick_delay();
    fed = pick_delay();
    mode_left = 0;
    reset_left = 3;
    a_left = 1;
    b_left = 1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      bit hi_was_on, lo_was_on, hi_cmd, lo_cmd;
      @(posedge clk);
      hi_was_on = model.db_hi();
      lo_was_on = model.db_lo();
      hi_cmd = cmd_hi();
      lo_cmd = cmd_lo();
      complementary_before = {complementary_before[0], !dual};
      if (rst_n) begin
        model.step(aq_a, aq_b, dual, inv, src, red, fed);
        count_edges(hi_cmd, lo_cmd, hi_was_on, lo_was_on);
      end
      #1;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end else if (cycle > 10 && $urandom_range(4999, 0) == 0) begin
        rst_n = 1'b0;
        resets_in_operation++;
        reset_left = $urandom_range(3, 1);
      end
      if (!rst_n) begin
        model.reset();
        {hi_cmd_run, lo_cmd_run} = '0;
        {hi_cmd_before, lo_cmd_before, hi_on_in_run, lo_on_in_run} = '0;
      end
      if (mode_left == 0) begin
        dual = ($urandom_range(3, 0) == 0);
        inv = $urandom_range(1, 0) != 0;
        src = $urandom_range(1, 0) != 0;
        red = pick_delay();
        fed = pick_delay();
        mode_left = (red > 100 || fed > 100) ? 6000 : $urandom_range(1500, 100);
      end
      mode_left--;
      // A delay lowered at a random cycle, sometimes while a side is on.
      if ($urandom_range(300, 0) == 0) begin
        if ((model.db_hi() || model.db_lo()) && red > 0) lowered_while_on++;
        red = 10'($urandom_range(int'(red), 0));
      end
      if (--a_left == 0) begin
        aq_a   = !aq_a;
        a_left = run_length();
      end
      if (--b_left == 0) begin
        aq_b   = !aq_b;
        b_left = run_length();
      end
      if (rst_n) begin
        if (dual) mode_cycles[2]++;
        else if (inv) mode_cycles[1]++;
        else mode_cycles[0]++;
        if (red == 0 || fed == 0) mode_cycles[3]++;
      end
      @(negedge clk);
      compare_cycle(cycle);
    end

    $display(
        "swallowed pulses %0d, turn-ons %0d, lowered while on %0d, modes %0d/%0d/%0d, zero delay %0d",
        short_pulses_swallowed, exact_turn_ons, lowered_while_on, mode_cycles[0], mode_cycles[1],
        mode_cycles[2], mode_cycles[3]);
    report.target($sformatf(
                  "pwm dead band equal to the model: %0d of %0d cycles; complementary overlaps %0d (make test, pwm_deadband)",
                  compared_cycles - mismatch_cycles,
                  compared_cycles,
                  complementary_overlaps
                  ));
    report.finish($sformatf(
                  ", %0d cycles, %0d resets in operation", compared_cycles, resets_in_operation),
                  short_pulses_swallowed > 0 && exact_turn_ons > 0 && lowered_while_on > 0
                  && mode_cycles[0] > 0 && mode_cycles[1] > 0 && mode_cycles[2] > 0
                  && mode_cycles[3] > 0 && resets_in_operation > 0);
  end

endmodule
