// Unit bench of ec_pipe: random programs, input samples, fetch stops, loads
// and resets against a class model of the unpipelined machine. Checks every
// retirement (valid, address, data, in-operand, cycle), and vpc, BR's taken
// flag, the fetch bank and address and the register file in every cycle.
module tb_ec_pipe;

  // A distinctive reset value per output port.
  localparam ec_pkg::ec_cfg_t TB_CFG = '{
      safe_out: {16'h8E07, 16'h7D16, 16'h6C25, 16'h5B34, 16'h4A43, 16'h3952, 16'h2861, 16'h1770}
  };
  localparam int unsigned DEFAULT_CYCLES = 40000;
  localparam int unsigned WATCHDOG_MARGIN = 2000;
  localparam int unsigned MAX_REPORTS = 20;
  // Running fetch retires at least once every five cycles.
  localparam int unsigned STALL_LIMIT = 64;
  localparam string TARGET_TEXT =
      "TARGET ec_pipe retirement cycle = n + fill latency 3 + 4 per taken branch:";

  logic clk;
  logic rst_n;
  logic fetch_stop;
  logic load;
  ec_pkg::pc_t load_pc;
  logic load_bank;
  logic clear;
  logic imem_bank;
  ec_pkg::pc_t imem_addr;
  ec_pkg::instr_t imem_data;
  ec_pkg::in_vec_t in_sample;
  ec_pkg::retire_t retire;
  ec_pkg::pc_t vpc;
  logic br_taken;

  // The program store: two banks, read combinationally at (bank, pc).
  ec_pkg::instr_t store_mem[ec_pkg::NBANKS][ec_pkg::PROG_DEPTH];
  assign imem_data = store_mem[imem_bank][imem_addr];

  ec_pipe #(
      .CFG(TB_CFG)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fetch_stop_i(fetch_stop),
      .load_i      (load),
      .load_pc_i   (load_pc),
      .load_bank_i (load_bank),
      .clear_i     (clear),
      .imem_bank_o (imem_bank),
      .imem_addr_o (imem_addr),
      .imem_data_i (imem_data),
      .in_sample_i (in_sample),
      .retire_o    (retire),
      .vpc_o       (vpc),
      .br_taken_o  (br_taken)
  );

  int unsigned watchdog_limit;

  ec_tb_clock u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(watchdog_limit),
      .clk_o           (clk)
  );

  function automatic int unsigned plusarg_or(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  ec_pipe_gen_pkg::ec_pipe_rng rng;
  ec_pipe_gen_pkg::ec_pipe_prog_gen gen;
  ec_pipe_gen_pkg::ec_pipe_stim stim;
  ec_pipe_model_pkg::ec_pipe_model model;

  ec_tb_pkg::ec_tb_report results = new(MAX_REPORTS);
  int unsigned retirements;
  int unsigned timing_errors;
  int unsigned stall_cycles;
  int unsigned rewrites;
  // BR taken-flag checks: all, expected high, and expected low in the first
  // cycle out of reset or after a load.
  int unsigned taken_flag_checks;
  int unsigned taken_flag_high;
  int unsigned taken_flag_low_after_reset;
  int unsigned taken_flag_low_after_load;
  bit reset_last_cycle;
  bit load_last_cycle;
  bit started;
  bit in_reset;
  bit verbose;

  function automatic void rewrite_bank(bit which);
    gen.generate_bank();
    for (int addr = 0; addr < ec_pkg::PROG_DEPTH; addr++) begin
      store_mem[which][addr] = gen.words[addr];
      model.write_word(which, addr, gen.words[addr]);
    end
    rewrites++;
  endfunction

  // BR's taken flag against the model: high exactly in the cycle after a
  // retirement whose result is zero, low in every other cycle.
  function automatic void check_br_taken(int unsigned cycle, bit expect_taken, bit after_reset,
                                         bit after_load);
    results.check_equal(cycle, "BR taken flag", 32'(br_taken), 32'(expect_taken));
    taken_flag_checks++;
    if (expect_taken) taken_flag_high++;
    if (!expect_taken && after_reset) taken_flag_low_after_reset++;
    if (!expect_taken && after_load) taken_flag_low_after_load++;
  endfunction

  // Register file against the model: an observation only.
  function automatic void check_regs(int unsigned cycle);
    for (int unsigned entry = 0; entry < ec_pkg::RF_DEPTH; entry++) begin
      results.check_equal(cycle, $sformatf("register file entry %0d", entry),
                          32'(u_dut.u_rf.mem_q[entry]), 32'(model.regs[entry]));
    end
  endfunction

  // One cycle, sampled before its closing edge; the model then takes the edge.
  function automatic void evaluate(int unsigned cycle, ec_pipe_gen_pkg::cycle_stim_t cycle_stim);
    ec_pipe_model_pkg::retirement_t step;
    bit expect_retire;
    ec_pkg::pc_t fetch_pc;
    if (cycle_stim.reset_active) begin
      if (!in_reset && cycle != 0) begin
        model.hits.resets++;
        if (model.in_flight.size() != 0) model.hits.resets_with_slots++;
        if (verbose)
          $display("cycle %0d reset with %0d slots in flight", cycle, model.in_flight.size());
      end
      in_reset = 1'b1;
      model.reset();
      started = 1'b0;
      stall_cycles = 0;
      results.check_equal(cycle, "retire valid in reset", 32'(retire.valid), 32'(0));
      results.check_equal(cycle, "vpc in reset", 32'(vpc), 32'(0));
      results.check_equal(cycle, "fetch address in reset", 32'(imem_addr), 32'(0));
      results.check_equal(cycle, "fetch bank in reset", 32'(imem_bank), 32'(0));
      check_br_taken(cycle, 1'b0, 1'b0, 1'b0);
      check_regs(cycle);
      reset_last_cycle = 1'b1;
      load_last_cycle  = 1'b0;
      return;
    end
    in_reset = 1'b0;
    model.begin_cycle(cycle, cycle_stim.fetch_stop, cycle_stim.in_sample);
    check_br_taken(cycle, model.br_holds_taken(), reset_last_cycle, load_last_cycle);
    reset_last_cycle = 1'b0;
    load_last_cycle  = cycle_stim.load;
    if (model.schedule_broken(cycle)) begin
      $display("TEST FAILED: bench fetch schedule left a fetch behind at cycle %0d", cycle);
      $fatal(1, "bench schedule");
    end
    results.check_equal(cycle, "vpc", 32'(vpc), 32'(model.pc));
    results.check_equal(cycle, "fetch bank", 32'(imem_bank), 32'(model.bank));
    // A fetch this cycle reads the word after every slot still in flight.
    if (model.in_flight.size() != 0 && model.in_flight[$].cycle == cycle) begin
      fetch_pc = model.pc + ec_pkg::pc_t'(model.in_flight.size() - 1);
      results.check_equal(cycle, "fetch address", 32'(imem_addr), 32'(fetch_pc));
    end
    check_regs(cycle);
    expect_retire = model.retires_in(cycle);
    results.check_equal(cycle, "retire valid", 32'(retire.valid), 32'(expect_retire));
    if (expect_retire && retire.valid !== 1'b1) timing_errors++;
    if (!expect_retire && retire.valid !== 1'b0) timing_errors++;
    if (expect_retire) begin
      step = model.retire(cycle);
      retirements++;
      stall_cycles = 0;
      if (verbose) begin
        $display("cycle %0d retire pc %0d fetched %0d wa %0d wd 0x%04h%s", cycle, step.pc,
                 step.fetch_cycle, step.wa, step.wd, step.taken ? " taken" : "");
      end
      if (retire.valid === 1'b1) begin
        results.check_equal(cycle, $sformatf("retire wa (pc %0d)", step.pc), 32'(retire.wa),
                            32'(step.wa));
        results.check_equal(cycle, $sformatf("retire wd (pc %0d)", step.pc), 32'(retire.wd),
                            32'(step.wd));
        if (step.reads_in) begin
          results.check_equal(cycle, $sformatf("retire in_operand (pc %0d)", step.pc),
                              32'(retire.in_operand), 32'(step.in_operand));
        end
      end
    end else if (started && !cycle_stim.fetch_stop) begin
      stall_cycles++;
      if (stall_cycles > STALL_LIMIT) begin
        $display("TEST FAILED: no retirement in %0d running cycles at cycle %0d", stall_cycles,
                 cycle);
        $fatal(1, "stall");
      end
    end
    if (cycle_stim.load) begin
      if (!model.pipe_empty()) begin
        $display("TEST FAILED: bench loaded at cycle %0d with slots in flight", cycle);
        $fatal(1, "bench load rule");
      end
      model.load(cycle, cycle_stim.load_pc, cycle_stim.load_bank, cycle_stim.clear);
      started = 1'b1;
      if (verbose) begin
        $display("cycle %0d load pc %0d bank %0d clear %0d", cycle, cycle_stim.load_pc,
                 cycle_stim.load_bank, cycle_stim.clear);
      end
    end
  endfunction

  function automatic bit report_cover();
    ec_pipe_model_pkg::hit_counts_t cov;
    bit missing;
    cov = model.hits;
    missing = 1'b0;
    $display("cover bypass P3 (distance 1)        %0d", cov.bypass[1]);
    $display("cover bypass P2 (distance 2)        %0d", cov.bypass[2]);
    $display("cover bypass RT (distance 3)        %0d", cov.bypass[3]);
    $display("cover newest of two writers         %0d", cov.bypass_two_writers);
    $display("cover IN reads                      %0d", cov.in_reads);
    $display("cover IN writes                     %0d", cov.in_writes);
    $display("cover IN read after write to it     %0d", cov.in_write_then_read);
    $display("cover OUT reads                     %0d", cov.out_reads);
    $display("cover OUT writes                    %0d", cov.out_writes);
    $display("cover taken branches                %0d", cov.taken);
    $display("cover taken to self                 %0d", cov.taken_to_self);
    $display("cover taken to pc+1                 %0d", cov.taken_to_next);
    $display("cover squashed slots                %0d", cov.squashed_slots);
    $display("cover squashed OUT writes           %0d", cov.squashed_out_writes);
    $display("cover fetch stops with valid slots  %0d", cov.stop_cycles_with_slots);
    $display("cover loads with clear              %0d", cov.loads_with_clear);
    $display("cover loads without clear           %0d", cov.loads_without_clear);
    $display("cover resets in mid-run             %0d", cov.resets);
    $display("cover resets with valid slots       %0d", cov.resets_with_slots);
    $display("cover bank rewrites                 %0d", rewrites);
    $display("COVER ec_pipe BR taken flag checked %0d cycles, high in %0d", taken_flag_checks,
             taken_flag_high);
    $display("COVER ec_pipe BR taken flag low in the cycle after a reset %0d, after a load %0d",
             taken_flag_low_after_reset, taken_flag_low_after_load);
    for (int func = 0; func < ec_pipe_model_pkg::NUM_FUNCS; func++) begin
      $display("cover ALU function %2d               %0d", func, cov.funcs[func]);
      if (cov.funcs[func] == 0) missing = 1'b1;
    end
    if (cov.bypass[1] == 0 || cov.bypass[2] == 0 || cov.bypass[3] == 0) missing = 1'b1;
    if (cov.bypass_two_writers == 0 || cov.in_reads == 0 || cov.in_writes == 0) missing = 1'b1;
    if (cov.in_write_then_read == 0 || cov.out_reads == 0 || cov.out_writes == 0) missing = 1'b1;
    if (cov.taken == 0 || cov.taken_to_self == 0 || cov.taken_to_next == 0) missing = 1'b1;
    if (cov.squashed_slots == 0 || cov.squashed_out_writes == 0) missing = 1'b1;
    if (cov.stop_cycles_with_slots == 0) missing = 1'b1;
    if (cov.loads_with_clear == 0 || cov.loads_without_clear == 0) missing = 1'b1;
    if (taken_flag_high == 0 || taken_flag_low_after_reset == 0) missing = 1'b1;
    if (taken_flag_low_after_load == 0) missing = 1'b1;
    return !missing;
  endfunction

  initial begin : main
    int unsigned seed;
    int unsigned num_cycles;
    int unsigned num_resets;
    ec_pipe_gen_pkg::cycle_stim_t cycle_stim;
    bit rewrite_target;
    bit cover_ok;
    bit passed;
    int unsigned reset_at;

    seed = plusarg_or("seed", 1);
    num_cycles = plusarg_or("cycles", DEFAULT_CYCLES);
    num_resets = plusarg_or("resets", 0);
    verbose = plusarg_or("verbose", 0) != 0;
    rng = new(seed);
    gen = new(rng);
    stim = new(rng);
    model = new(TB_CFG);
    stim.stop_rate = plusarg_or("stop_rate", stim.stop_rate);
    stim.load_rate = plusarg_or("load_rate", stim.load_rate);
    stim.rewrite_rate = plusarg_or("rewrite_rate", stim.rewrite_rate);
    stim.long_stop_share = plusarg_or("long_stop_share", stim.long_stop_share);
    for (int idx = 0; idx < int'(num_resets); idx++) begin
      reset_at = num_cycles / 10 + rng.below(num_cycles * 8 / 10 / num_resets);
      reset_at += idx * (num_cycles * 8 / 10 / num_resets);
      stim.reset_cycles.push_back(reset_at);
    end
    $display("ec_pipe bench: seed %0d, %0d cycles, stop_rate %0d, load_rate %0d, %0d resets", seed,
             num_cycles, stim.stop_rate, stim.load_rate, num_resets);

    watchdog_limit = num_cycles + WATCHDOG_MARGIN;
    retirements = 0;
    timing_errors = 0;
    stall_cycles = 0;
    rewrites = 0;
    taken_flag_checks = 0;
    taken_flag_high = 0;
    taken_flag_low_after_reset = 0;
    taken_flag_low_after_load = 0;
    reset_last_cycle = 1'b0;
    load_last_cycle = 1'b0;
    started = 1'b0;
    in_reset = 1'b0;
    rewrite_bank(1'b0);
    rewrite_bank(1'b1);
    // Reset is asserted from power-up; the flops start from random values.
    rst_n = 1'b0;
    fetch_stop = 1'b1;
    load = 1'b0;
    load_pc = '0;
    load_bank = 1'b0;
    clear = 1'b0;
    in_sample = '0;
    stim.start_reset();

    for (int unsigned cycle = 0; cycle < num_cycles; cycle++) begin
      @(posedge clk);
      #1;
      cycle_stim = stim.next(cycle, model.bank, started);
      if (cycle == 0 && !cycle_stim.reset_active) begin
        $display("TEST FAILED: no reset at start");
        $fatal(1, "bench reset");
      end
      if (cycle_stim.rewrite && !cycle_stim.reset_active) begin
        // Only a bank the engine does not run from, unless it is halted.
        if (stim.is_load_pending() && (!started || stim.pending_bank() != model.bank)) begin
          rewrite_target = stim.pending_bank();
        end else if (started) begin
          rewrite_target = !model.bank;
        end else begin
          rewrite_target = rng.below(2) != 0;
        end
        rewrite_bank(rewrite_target);
      end
      fetch_stop = cycle_stim.fetch_stop;
      load = cycle_stim.load;
      // Load fields are don't-care without load; clear comes only with it.
      load_pc = cycle_stim.load ? cycle_stim.load_pc : ec_pkg::pc_t'(rng.below(64));
      load_bank = cycle_stim.load ? cycle_stim.load_bank : rng.below(2) != 0;
      clear = cycle_stim.load && cycle_stim.clear;
      in_sample = cycle_stim.in_sample;
      #1;
      // Reset asserts and releases between clock edges.
      rst_n = !cycle_stim.reset_active;
      @(negedge clk);
      evaluate(cycle, cycle_stim);
      if (results.errors >= MAX_REPORTS) break;
    end

    cover_ok = report_cover();
    $display("checks %0d, errors %0d, retirements %0d, closed-form checks %0d in %0d segments",
             results.checks, results.errors, retirements, model.formula_checked, model.segments);
    if (model.formula_errors != 0) begin
      $display("ERROR: %0d retirements off the closed form s + (n-1) + 3 + 4B",
               model.formula_errors);
    end
    if (!cover_ok) $display("ERROR: a cover point was never hit");
    passed = results.errors == 0 && timing_errors == 0 && model.formula_errors == 0 &&
        results.checks != 0 && retirements != 0 && model.formula_checked != 0 && cover_ok;
    // The target counts only when every retirement of the run matched.
    if (passed)
      $display("%s exact on %0d retirements (make test)", TARGET_TEXT, model.formula_checked);
    results.finish($sformatf(", seed %0d", seed), passed);
  end

endmodule
