// Unit bench of ec_fault_ctrl: each cause latches the fault, the first
// mismatching cycle's causes are kept, each clear bit clears only its flop,
// a mismatch beats a clearing load and leaves the recorded cause as it was,
// and reset clears asynchronously.
module tb_ec_fault_ctrl;

  localparam int unsigned NUM_RANDOM_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam logic [1:0] CLEAR_NONE = 2'b00;
  localparam logic [1:0] CLEAR_A = 2'b01;
  localparam logic [1:0] CLEAR_B = 2'b10;
  localparam logic [1:0] CLEAR_BOTH = 2'b11;
  localparam ec_pkg::fault_cause_t NO_CAUSE = '0;

  logic clk;
  logic rst_n;
  ec_pkg::fault_cause_t mismatch;
  logic [1:0] clear;
  logic fault;
  ec_pkg::fault_cause_t fault_cause;

  int unsigned latches;
  int unsigned clears_won_by_mismatch;
  // Cover counts of the clear-with-mismatch corners, split by whether the
  // fault was latched before the edge and by which clear bits were high.
  // "Distinct" counts only the cycles whose new bits differ from the kept
  // cause, the ones in which keeping and reloading can be told apart.
  int unsigned cov_both_clear_latched;
  int unsigned cov_both_clear_latched_distinct;
  int unsigned cov_single_clear_latched;
  int unsigned cov_single_clear_latched_distinct;
  int unsigned cov_both_clear_unlatched;
  int unsigned cov_single_clear_unlatched;
  int unsigned cov_split_clear_cause_kept;
  int unsigned cov_reload_after_split_clear;
  int unsigned cov_corner_checked;

  // Model state: the two fault flops and the cause register, written from
  // the interface description of ec_fault_ctrl. model_corner names the
  // corner the last edge exercised, so a failing check says which one.
  bit model_fault_a;
  bit model_fault_b;
  ec_pkg::fault_cause_t model_cause;
  bit model_known;
  string model_corner;
  bit model_corner_pending;

  ec_fault_ctrl u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .mismatch_i   (mismatch),
      .clear_i      (clear),
      .fault_o      (fault),
      .fault_cause_o(fault_cause)
  );

  ec_tb_clock u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(WATCHDOG_CYCLES),
      .clk_o           (clk)
  );

  ec_tb_pkg::ec_tb_report results = new(MAX_REPORTS);

  // Error lines name the bench cycle (rising edges so far) and the time.
  function automatic void report(string message);
    results.error($sformatf("cycle %0d t=%0t: %s", u_clock.cycle_count, $time, message));
  endfunction

  function automatic void model_reset();
    model_fault_a = 1'b0;
    model_fault_b = 1'b0;
    model_cause = NO_CAUSE;
    model_known = 1'b1;
    model_corner = "";
    model_corner_pending = 1'b0;
  endfunction

  // Tallies the corner one edge exercises, from the state before the edge.
  function automatic void count_corner(ec_pkg::fault_cause_t mismatch_bits, logic [1:0] clear_bits,
                                       bit fault_before);
    bit any_mismatch;
    bit distinct;
    any_mismatch = (mismatch_bits != NO_CAUSE);
    distinct = (mismatch_bits != model_cause);
    model_corner = "";
    if (any_mismatch && clear_bits != CLEAR_NONE) begin
      clears_won_by_mismatch++;
      if (fault_before && clear_bits == CLEAR_BOTH) begin
        cov_both_clear_latched++;
        if (distinct) cov_both_clear_latched_distinct++;
        model_corner = "mismatch with clearing load of both copies, fault latched";
      end else if (fault_before) begin
        cov_single_clear_latched++;
        if (distinct) cov_single_clear_latched_distinct++;
        model_corner = "mismatch with one copy's clearing load, fault latched";
      end else if (clear_bits == CLEAR_BOTH) begin
        cov_both_clear_unlatched++;
        model_corner = "mismatch with clearing load of both copies, fault clear";
      end else begin
        cov_single_clear_unlatched++;
        model_corner = "mismatch with one copy's clearing load, fault clear";
      end
    end else if (any_mismatch && !fault_before && model_cause != NO_CAUSE) begin
      cov_reload_after_split_clear++;
      model_corner = "mismatch after the flops were cleared one copy at a time";
    end
  endfunction

  // One clock edge of the specification, from the inputs of the cycle.
  // Each fault flop is set by any mismatch and cleared by its own clear bit
  // only in a cycle without mismatch. The cause register loads the mismatch
  // bits only while fault_o is low and clears only when both clear bits are
  // high without mismatch. So a mismatch that meets a clearing load while
  // the fault is latched leaves the cause of the first mismatching cycle in
  // place: the load loses, the fault never cleared, and that first cycle is
  // still the first one.
  function automatic void model_step(ec_pkg::fault_cause_t mismatch_bits, logic [1:0] clear_bits);
    bit any_mismatch;
    bit fault_before;
    any_mismatch = (mismatch_bits != NO_CAUSE);
    fault_before = model_fault_a || model_fault_b;
    count_corner(mismatch_bits, clear_bits, fault_before);
    if (any_mismatch && !fault_before) begin
      model_cause = mismatch_bits;
      latches++;
    end else if (!any_mismatch && clear_bits == CLEAR_BOTH) begin
      model_cause = NO_CAUSE;
    end
    model_fault_a = any_mismatch ? 1'b1 : (clear_bits[0] ? 1'b0 : model_fault_a);
    model_fault_b = any_mismatch ? 1'b1 : (clear_bits[1] ? 1'b0 : model_fault_b);
    // One copy's clear took the last set flop down: the fault is gone but
    // the cause record stays until both copies clear together.
    if (fault_before && !model_fault_a && !model_fault_b && model_cause != NO_CAUSE) begin
      cov_split_clear_cause_kept++;
      if (model_corner == "") model_corner = "last fault flop cleared by one copy, cause kept";
    end
    model_corner_pending = (model_corner != "");
  endfunction

  task automatic check_outputs(string where);
    logic  expected_fault;
    string context_text;
    if (!model_known) return;
    expected_fault = model_fault_a || model_fault_b;
    context_text   = (model_corner == "") ? where : {where, " after ", model_corner};
    results.checks += 2;
    if (model_corner_pending) begin
      cov_corner_checked++;
      model_corner_pending = 1'b0;
    end
    if (fault !== expected_fault) begin
      report($sformatf(
             "%s: fault_o %b, expected %b (flops A %b B %b)",
             context_text,
             fault,
             expected_fault,
             model_fault_a,
             model_fault_b
             ));
    end
    if (fault_cause !== model_cause) begin
      report($sformatf("%s: fault_cause_o %b, expected %b", context_text, fault_cause, model_cause
             ));
    end
  endtask

  // Drives one cycle's inputs after the falling edge, checks the state
  // before the rising edge and steps the model at it.
  task automatic cycle(ec_pkg::fault_cause_t mismatch_bits, logic [1:0] clear_bits);
    @(negedge clk);
    check_outputs("before the edge");
    mismatch = mismatch_bits;
    clear = clear_bits;
    #1;
    // Registered outputs: nothing changes inside the cycle.
    check_outputs("inputs applied, same cycle");
    @(posedge clk);
    if (rst_n) model_step(mismatch_bits, clear_bits);
  endtask

  task automatic idle(int count);
    repeat (count) cycle(NO_CAUSE, CLEAR_NONE);
  endtask

  // Asserts reset a random time after the falling edge (no clock edge in
  // between), checks the cleared state in that time step, releases it
  // between edges.
  task automatic pulse_reset(ec_pkg::fault_cause_t mismatch_bits);
    @(negedge clk);
    mismatch = mismatch_bits;
    clear = CLEAR_NONE;
    repeat ($urandom_range(3, 1)) #1;
    rst_n = 1'b0;
    model_reset();
    #1;
    check_outputs("reset asserted mid-cycle");
    repeat ($urandom_range(
        2, 0
    )) begin
      // Mismatches during reset must not latch.
      @(posedge clk);
      #1;
      check_outputs("held in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    mismatch = NO_CAUSE;
    #1;
    check_outputs("reset released");
  endtask

  function automatic ec_pkg::fault_cause_t random_cause();
    return ec_pkg::fault_cause_t'($urandom_range(15, 1));
  endfunction

  task automatic expect_fault(bit expected, string what);
    results.checks++;
    if (fault !== expected) report($sformatf("%s: fault_o %b, expected %b", what, fault, expected));
  endtask

  // Directed expectations, worked out by hand from the specification and
  // compared besides the model's own per-cycle check.
  task automatic expect_state(bit expected_fault, ec_pkg::fault_cause_t expected_cause,
                              string what);
    expect_fault(expected_fault, what);
    results.checks++;
    if (fault_cause !== expected_cause) begin
      report($sformatf("%s: fault_cause_o %b, expected %b", what, fault_cause, expected_cause));
    end
  endtask

  initial begin
    int seed;
    process stimulus;
    latches = 0;
    clears_won_by_mismatch = 0;
    cov_both_clear_latched = 0;
    cov_both_clear_latched_distinct = 0;
    cov_single_clear_latched = 0;
    cov_single_clear_latched_distinct = 0;
    cov_both_clear_unlatched = 0;
    cov_single_clear_unlatched = 0;
    cov_split_clear_cause_kept = 0;
    cov_reload_after_split_clear = 0;
    cov_corner_checked = 0;
    model_known = 1'b0;
    model_corner = "";
    model_corner_pending = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_ec_fault_ctrl: seed %0d", seed);

    // Random initial state, running clock, then reset between edges.
    rst_n = 1'b1;
    mismatch = NO_CAUSE;
    clear = CLEAR_NONE;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    pulse_reset(random_cause());
    idle(2);

    // Each single cause sets the fault on the next cycle and is recorded.
    for (int cause_bit = 0; cause_bit < 4; cause_bit++) begin
      ec_pkg::fault_cause_t one_cause;
      one_cause = ec_pkg::fault_cause_t'(4'(1) << cause_bit);
      cycle(one_cause, CLEAR_NONE);
      #1;
      expect_fault(1'b1, $sformatf("cause %b one cycle later", one_cause));
      // Later causes are ignored while the fault is latched.
      cycle(ec_pkg::fault_cause_t'(~one_cause), CLEAR_NONE);
      cycle(random_cause(), CLEAR_NONE);
      idle(2);
      // A clearing load (both bits) with no mismatch clears fault and cause.
      cycle(NO_CAUSE, CLEAR_BOTH);
      #1;
      expect_fault(1'b0, "after clearing load");
      idle(1);
    end

    // Every cause combination is recorded whole.
    for (int bits = 1; bits < 16; bits++) begin
      cycle(ec_pkg::fault_cause_t'(bits), CLEAR_NONE);
      cycle(random_cause(), CLEAR_NONE);
      cycle(NO_CAUSE, CLEAR_BOTH);
    end

    // Clearing one flop leaves fault_o high through the other one. The
    // cause record clears only when both copies clear in one cycle, so it
    // outlives a fault cleared one copy at a time, and the next mismatch,
    // arriving with fault_o low, is a first mismatching cycle again.
    cycle(4'b0010, CLEAR_NONE);
    cycle(NO_CAUSE, CLEAR_A);
    #1;
    expect_state(1'b1, 4'b0010, "only flop A cleared");
    idle(2);
    cycle(NO_CAUSE, CLEAR_B);
    #1;
    expect_state(1'b0, 4'b0010, "flop B cleared after flop A");
    idle(1);
    cycle(4'b0100, CLEAR_NONE);
    #1;
    expect_state(1'b1, 4'b0100, "mismatch after split clears");
    cycle(NO_CAUSE, CLEAR_B);
    #1;
    expect_state(1'b1, 4'b0100, "only flop B cleared");
    cycle(NO_CAUSE, CLEAR_A);
    #1;
    expect_state(1'b0, 4'b0100, "flop A cleared after flop B");
    cycle(NO_CAUSE, CLEAR_BOTH);
    #1;
    expect_state(1'b0, NO_CAUSE, "clearing load of both copies, fault already clear");

    // A mismatch in the cycle of the clearing load wins: the load clears
    // nothing. With the fault latched the cause register neither loads
    // (fault_o is high) nor clears (there is a mismatch), so it keeps the
    // first mismatching cycle's bits, however often the corner repeats.
    cycle(4'b0001, CLEAR_NONE);
    cycle(4'b1000, CLEAR_BOTH);
    #1;
    expect_state(1'b1, 4'b0001, "mismatch with clearing load, fault latched");
    cycle(4'b1110, CLEAR_BOTH);
    #1;
    expect_state(1'b1, 4'b0001, "second mismatch with clearing load, fault latched");
    cycle(NO_CAUSE, CLEAR_BOTH);
    #1;
    expect_state(1'b0, NO_CAUSE, "clean clearing load after the lost ones");
    // With the fault clear the same cycle is the first mismatching one.
    cycle(4'b0100, CLEAR_BOTH);
    #1;
    expect_state(1'b1, 4'b0100, "mismatch with clearing load, fault clear before");
    // One copy's clear with a mismatch: both flops stay set, cause kept.
    cycle(4'b0010, CLEAR_A);
    #1;
    expect_state(1'b1, 4'b0100, "mismatch with copy A's clear, fault latched");
    cycle(4'b0001, CLEAR_B);
    #1;
    expect_state(1'b1, 4'b0100, "mismatch with copy B's clear, fault latched");
    // Had copy B's clear above beaten its mismatch, copy A's clear alone
    // would take fault_o low here.
    cycle(NO_CAUSE, CLEAR_A);
    #1;
    expect_state(1'b1, 4'b0100, "copy A's clear after lost single clears");
    cycle(NO_CAUSE, CLEAR_BOTH);
    #1;
    expect_state(1'b0, NO_CAUSE, "clearing load after single clears");
    // One copy's clear with a mismatch while the fault is clear: recorded.
    cycle(4'b1001, CLEAR_B);
    #1;
    expect_state(1'b1, 4'b1001, "mismatch with copy B's clear, fault clear before");
    cycle(NO_CAUSE, CLEAR_BOTH);
    cycle(4'b0110, CLEAR_A);
    #1;
    expect_state(1'b1, 4'b0110, "mismatch with copy A's clear, fault clear before");
    cycle(NO_CAUSE, CLEAR_BOTH);
    idle(1);

    // Reset clears a latched fault asynchronously.
    cycle(4'b1010, CLEAR_NONE);
    pulse_reset(NO_CAUSE);
    cycle(4'b0011, CLEAR_NONE);
    pulse_reset(4'b1111);
    idle(2);

    // Random traffic: mostly quiet, bursts of mismatches, clears of every
    // kind, resets now and then.
    for (int count = 0; count < NUM_RANDOM_CYCLES; count++) begin
      ec_pkg::fault_cause_t mismatch_bits;
      logic [1:0] clear_bits;
      mismatch_bits = ($urandom_range(9, 0) < 2) ? random_cause() : NO_CAUSE;
      clear_bits = ($urandom_range(9, 0) < 3) ? 2'($urandom_range(3, 1)) : CLEAR_NONE;
      if ($urandom_range(499, 0) == 0) pulse_reset(mismatch_bits);
      else cycle(mismatch_bits, clear_bits);
    end
    idle(1);

    $display("COVER latches %0d, clears that met a mismatch %0d, corners checked %0d", latches,
             clears_won_by_mismatch, cov_corner_checked);
    $display("COVER mismatch with both clears, fault latched: %0d (new bits differ from %s %0d)",
             cov_both_clear_latched, "the kept cause", cov_both_clear_latched_distinct);
    $display("COVER mismatch with one clear, fault latched: %0d (new bits differ from %s %0d)",
             cov_single_clear_latched, "the kept cause", cov_single_clear_latched_distinct);
    $display("COVER mismatch with both clears, fault clear: %0d; with one clear: %0d",
             cov_both_clear_unlatched, cov_single_clear_unlatched);
    $display("COVER fault cleared one copy at a time, cause kept: %0d; next mismatch reloads: %0d",
             cov_split_clear_cause_kept, cov_reload_after_split_clear);
    if (latches == 0 || cov_both_clear_latched_distinct == 0 ||
        cov_single_clear_latched_distinct == 0 || cov_both_clear_unlatched == 0 ||
        cov_single_clear_unlatched == 0 || cov_split_clear_cause_kept == 0 ||
        cov_reload_after_split_clear == 0) begin
      report("traffic missed a corner");
    end
    results.finish($sformatf(", seed %0d", seed));
  end

endmodule
