// Unit bench of ec_fault_ctrl: each cause latches the fault, the first
// mismatching cycle's causes are kept, each clear bit clears only its flop,
// a mismatch beats a clear, and reset clears asynchronously.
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

  int unsigned checks;
  int unsigned errors;
  int unsigned cycles;
  int unsigned latches;
  int unsigned clears_won_by_mismatch;
  int unsigned ambiguous_hold;
  int unsigned ambiguous_reload;

  // Model state: the two fault flops and the cause register. When a
  // clearing load meets a mismatch while the fault is latched the
  // specification leaves the cause record open between keeping the first
  // cause and taking the new one; cause_alt_valid marks that.
  bit model_fault_a;
  bit model_fault_b;
  ec_pkg::fault_cause_t model_cause;
  ec_pkg::fault_cause_t model_cause_alt;
  bit model_cause_alt_valid;
  bit model_known;

  ec_fault_ctrl u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .mismatch_i   (mismatch),
      .clear_i      (clear),
      .fault_o      (fault),
      .fault_cause_o(fault_cause)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR cycle %0d t=%0t: %s", cycles, $time, message);
  endfunction

  function automatic void model_reset();
    model_fault_a = 1'b0;
    model_fault_b = 1'b0;
    model_cause = NO_CAUSE;
    model_cause_alt_valid = 1'b0;
    model_known = 1'b1;
  endfunction

  // One clock edge of the specification, from the inputs of the cycle.
  function automatic void model_step(ec_pkg::fault_cause_t mismatch_bits, logic [1:0] clear_bits);
    bit any_mismatch;
    bit fault_before;
    any_mismatch = (mismatch_bits != NO_CAUSE);
    fault_before = model_fault_a || model_fault_b;
    if (any_mismatch && fault_before && clear_bits == CLEAR_BOTH) begin
      model_cause_alt = mismatch_bits;
      model_cause_alt_valid = 1'b1;
    end else if (any_mismatch && !fault_before) begin
      model_cause = mismatch_bits;
      latches++;
    end else if (!any_mismatch && clear_bits == CLEAR_BOTH) begin
      model_cause = NO_CAUSE;
    end
    if (any_mismatch && clear_bits != CLEAR_NONE) clears_won_by_mismatch++;
    model_fault_a = any_mismatch ? 1'b1 : (clear_bits[0] ? 1'b0 : model_fault_a);
    model_fault_b = any_mismatch ? 1'b1 : (clear_bits[1] ? 1'b0 : model_fault_b);
  endfunction

  task automatic check_outputs(string where);
    logic expected_fault;
    if (!model_known) return;
    expected_fault = model_fault_a || model_fault_b;
    checks += 2;
    if (fault !== expected_fault) begin
      report($sformatf(
             "%s: fault_o %b, expected %b (flops A %b B %b)",
             where,
             fault,
             expected_fault,
             model_fault_a,
             model_fault_b
             ));
    end
    if (model_cause_alt_valid) begin
      // Either reading of the open case is accepted, never anything else;
      // the model then follows the one taken.
      if (fault_cause === model_cause_alt && model_cause_alt != model_cause) begin
        ambiguous_reload++;
        model_cause = model_cause_alt;
      end else if (fault_cause === model_cause) begin
        ambiguous_hold++;
      end else begin
        report($sformatf(
               "%s: fault_cause_o %b, expected %b (kept) or %b (new)",
               where,
               fault_cause,
               model_cause,
               model_cause_alt
               ));
      end
      model_cause_alt_valid = 1'b0;
    end else if (fault_cause !== model_cause) begin
      report($sformatf("%s: fault_cause_o %b, expected %b", where, fault_cause, model_cause));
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
    checks++;
    if (fault !== expected) report($sformatf("%s: fault_o %b, expected %b", what, fault, expected));
  endtask

  initial begin
    int seed;
    process stimulus;
    checks = 0;
    errors = 0;
    cycles = 0;
    latches = 0;
    clears_won_by_mismatch = 0;
    ambiguous_hold = 0;
    ambiguous_reload = 0;
    model_known = 1'b0;
    model_cause_alt_valid = 1'b0;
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

    // Clearing one flop leaves fault_o high through the other one.
    cycle(4'b0010, CLEAR_NONE);
    cycle(NO_CAUSE, CLEAR_A);
    #1;
    expect_fault(1'b1, "only flop A cleared");
    idle(2);
    cycle(NO_CAUSE, CLEAR_B);
    #1;
    expect_fault(1'b0, "flop B cleared after flop A");
    idle(1);
    cycle(4'b0100, CLEAR_NONE);
    cycle(NO_CAUSE, CLEAR_B);
    #1;
    expect_fault(1'b1, "only flop B cleared");
    cycle(NO_CAUSE, CLEAR_A);
    #1;
    expect_fault(1'b0, "flop A cleared after flop B");
    cycle(NO_CAUSE, CLEAR_BOTH);

    // A mismatch in the cycle of the clearing load wins.
    cycle(4'b0001, CLEAR_NONE);
    cycle(4'b1000, CLEAR_BOTH);
    #1;
    expect_fault(1'b1, "mismatch with clearing load, fault latched");
    cycle(NO_CAUSE, CLEAR_BOTH);
    cycle(4'b0100, CLEAR_BOTH);
    #1;
    expect_fault(1'b1, "mismatch with clearing load, fault clear before");
    cycle(4'b0010, CLEAR_A);
    cycle(4'b0001, CLEAR_B);
    #1;
    expect_fault(1'b1, "mismatch with single clear bits");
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

    $display("tb_ec_fault_ctrl: %0d latches, %0d clears met a mismatch", latches,
             clears_won_by_mismatch);
    $display("tb_ec_fault_ctrl: clearing load with mismatch while latched: cause kept %0d, %s %0d",
             ambiguous_hold, "cause reloaded", ambiguous_reload);
    if (latches == 0 || clears_won_by_mismatch == 0) report("traffic missed a case");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d checks, seed %0d", checks, seed);
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks, seed %0d", errors, checks, seed);
      $fatal(1, "ec_fault_ctrl mismatches");
    end
    $finish;
  end

endmodule
