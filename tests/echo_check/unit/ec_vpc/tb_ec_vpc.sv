// Unit bench of ec_vpc: every combination of the three slot valid bits and
// the BR taken bit, exhaustive over pc and target, wrap-around modulo 64.
module tb_ec_vpc;

  localparam int unsigned NUM_RANDOM = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int PC_SPAN = 64;

  logic clk;
  ec_pkg::pc_t pc;
  logic br_taken;
  ec_pkg::pc_t br_target;
  logic valid_p3;
  logic valid_p2;
  logic valid_rt;
  ec_pkg::pc_t vpc;

  int unsigned wrap_checks;
  ec_tb_pkg::ec_tb_report results = new(MAX_REPORTS);

  ec_vpc u_dut (
      .pc_i       (pc),
      .br_taken_i (br_taken),
      .br_target_i(br_target),
      .valid_p3_i (valid_p3),
      .valid_p2_i (valid_p2),
      .valid_rt_i (valid_rt),
      .vpc_o      (vpc)
  );

  ec_tb_clock u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(WATCHDOG_CYCLES),
      .clk_o           (clk)
  );

  // The restated virtual PC in integer arithmetic: the BR target when BR is
  // taken, else pc minus the number of valid slots in flight, modulo 64.
  function automatic int expected_vpc(int pc_value, bit taken, int target_value, int valid_count);
    if (taken) return target_value;
    return (pc_value - valid_count + PC_SPAN) % PC_SPAN;
  endfunction

  // Drives one combination; the four low bits of combo are the valid bits
  // (RT, P2, P3) and br_taken.
  task automatic apply_and_check(int pc_value, int target_value, int combo);
    int valid_count;
    int expected;
    pc = ec_pkg::pc_t'(pc_value);
    br_target = ec_pkg::pc_t'(target_value);
    valid_rt = combo[0];
    valid_p2 = combo[1];
    valid_p3 = combo[2];
    br_taken = combo[3];
    #1;
    valid_count = int'(combo[0]) + int'(combo[1]) + int'(combo[2]);
    expected = expected_vpc(pc_value, combo[3], target_value, valid_count);
    results.checks++;
    if (!combo[3] && pc_value < valid_count) wrap_checks++;
    if (vpc !== ec_pkg::pc_t'(expected)) begin
      results.error($sformatf(
                    "pc %0d taken %b target %0d valid p3 %b p2 %b rt %b: vpc %0d, expected %0d",
                    pc_value,
                    combo[3],
                    target_value,
                    combo[2],
                    combo[1],
                    combo[0],
                    vpc,
                    expected
                    ));
    end
  endtask

  initial begin
    int seed;
    process stimulus;
    wrap_checks = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_ec_vpc: seed %0d", seed);

    // Exhaustive: every pc, every target, every combination of the four
    // control bits, one clock period per pc.
    for (int pc_value = 0; pc_value < PC_SPAN; pc_value++) begin
      @(negedge clk);
      for (int target_value = 0; target_value < PC_SPAN; target_value++) begin
        for (int combo = 0; combo < 16; combo++) begin
          apply_and_check(pc_value, target_value, combo);
        end
      end
    end

    // Random order, including back-to-back changes of single inputs.
    for (int vector = 0; vector < NUM_RANDOM; vector++) begin
      if (vector % 64 == 0) @(negedge clk);
      apply_and_check(int'($urandom_range(PC_SPAN - 1, 0)), int'($urandom_range(PC_SPAN - 1, 0)),
                      int'($urandom_range(15, 0)));
    end

    if (wrap_checks == 0) results.error("no wrap-around case was checked");
    results.finish($sformatf(" (%0d across the wrap), seed %0d", wrap_checks, seed));
  end

endmodule
