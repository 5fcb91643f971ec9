// Top-level bench of echo_check: the random run and the directed corner
// cases, selected by +test=, all checked cycle by cycle against the bench's
// reference model, with hand-computed values in the directed cases, the
// deliberate-upset window of the fault test and a store contents check.
module tb_echo_check;

  typedef ec_top_pkg::instr_t instr_t;
  typedef ec_top_pkg::data_t data_t;

  localparam int F_ADD = int'(ec_pkg::ALU_ADD);
  localparam int F_AND = int'(ec_pkg::ALU_AND);
  localparam int F_LDI = int'(ec_pkg::ALU_LDI);
  localparam int unsigned DIRECTED_WATCHDOG_CYCLES = 200000;
  localparam int unsigned RANDOM_WATCHDOG_MARGIN = 10000;

  // Filler word: R15 = 1, never zero, so it falls through.
  localparam instr_t FILLER = {6'd0, 4'(F_LDI), 5'd15, 5'd0, 12'd1};

  ec_top_if tif ();

  echo_check #(
      .CFG(ec_top_pkg::TB_CFG)
  ) dut (
      .clk_i        (tif.clk),
      .rst_ni       (tif.rst_ni),
      .prog_req_i   (tif.prog_req),
      .prog_err_o   (tif.prog_err),
      .cfg_req_i    (tif.cfg_req),
      .cfg_ack_o    (tif.cfg_ack),
      .in_i         (tif.in_vec),
      .out_o        (tif.out_vec),
      .fault_o      (tif.fault),
      .fault_cause_o(tif.fault_cause)
  );

  // The retire slot is internal: the monitor reads the pipeline's retire
  // output through the hierarchy.
  assign tif.retire = dut.u_pipe.retire_o;

  // Clock and cycle watchdog, independent of the bench loop (a hung wait
  // also fails); each test sets its limit before the first edge.
  int unsigned watchdog_max = DIRECTED_WATCHDOG_CYCLES;

  ec_tb_clock u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(watchdog_max),
      .clk_o           (tif.clk)
  );

  // Power-up window only: from random initial state the synchronized reset
  // may already start low, so the first falling edge of the raw reset gives
  // no edge on it and the asynchronously reset flops keep their random
  // values until the first clock edge applies the reset. The RTL's
  // assertions would judge that random state at the first edge, so they
  // start just after it and stay on for the rest of the run.
  initial begin
    $assertoff(0, dut);
    @(posedge tif.clk);
    #1;
    $asserton(0, dut);
  end

  ec_top_pkg::ec_env env;

  function automatic instr_t op(int target, int func, int wa, int ra, ec_pkg::imm_t imm);
    return ec_top_pkg::asm_word(target, func, wa, ra, int'(imm));
  endfunction

  function automatic int in_a(int k);
    return ec_top_pkg::in_addr(k);
  endfunction

  function automatic int out_a(int k);
    return ec_top_pkg::out_addr(k);
  endfunction

  function automatic data_t safe(int k);
    return ec_top_pkg::TB_SAFE_OUT[k];
  endfunction

  task automatic fill(output instr_t prog[ec_top_pkg::PROG_WORDS]);
    foreach (prog[i]) prog[i] = FILLER;
  endtask

  // A word that must never run: it writes 0xBAD to OUT7, which the tests
  // check stays at SAFE_OUT.
  function automatic instr_t garbage_word();
    return op(40, F_LDI, out_a(7), 0, 12'hBAD);
  endfunction

  // Program of the reset tests: word 0 loads base into register reg_addr,
  // word k (1 to outs) writes that register plus k to OUT first_out + k - 1,
  // and word outs + 1 (zero) branches to itself; filler elsewhere.
  task automatic counting_program(output instr_t prog[ec_top_pkg::PROG_WORDS], input int reg_addr,
                                  input ec_pkg::imm_t base, input int first_out, input int outs);
    fill(prog);
    prog[0] = op(0, F_LDI, reg_addr, 0, base);
    for (int k = 1; k <= outs; k++)
      prog[k] = op(0, F_ADD, out_a(first_out + k - 1), reg_addr, ec_pkg::imm_t'(k));
    prog[outs+1] = op(outs + 1, F_LDI, 0, 0, 0);
  endtask

  // Register and first OUT port of each bank's program in the reset tests.
  function automatic int reset_prog_reg(bit bank);
    return bank ? 2 : 1;
  endfunction

  function automatic int reset_prog_out(bit bank);
    return bank ? 2 : 0;
  endfunction

  // Hand values of the store's words for the reset tests, and the words
  // written in a cycle in which rst_ni fell, which no check reads.
  instr_t store_expect[ec_pkg::NBANKS][ec_top_pkg::PROG_WORDS];
  bit store_excluded[ec_pkg::NBANKS][ec_top_pkg::PROG_WORDS];

  // The two programs of the reset tests, loaded and taken as the store's
  // hand values with no word excluded: bank 0 counts from base0 in R1 into
  // OUT0 on, bank 1 from base1 in R2 into OUT2 on.
  task automatic load_reset_programs(input ec_pkg::imm_t base0, input int outs0,
                                     input ec_pkg::imm_t base1, input int outs1);
    instr_t p0[ec_top_pkg::PROG_WORDS];
    instr_t p1[ec_top_pkg::PROG_WORDS];
    counting_program(p0, reset_prog_reg(1'b0), base0, reset_prog_out(1'b0), outs0);
    counting_program(p1, reset_prog_reg(1'b1), base1, reset_prog_out(1'b1), outs1);
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p1);
    store_expect[0] = p0;
    store_expect[1] = p1;
    foreach (store_excluded[b, a]) store_excluded[b][a] = 1'b0;
  endtask

  // Every word of both banks against its hand value but the excluded ones.
  task automatic check_hand_store(string what);
    instr_t word;
    for (int b = 0; b < ec_pkg::NBANKS; b++) begin
      for (int a = 0; a < ec_top_pkg::PROG_WORDS; a++) begin
        if (store_excluded[b][a]) continue;
        word = (b == 0) ? dut.u_store.gen_bank[0].u_bank.mem_q[a] :
            dut.u_store.gen_bank[1].u_bank.mem_q[a];
        env.sb.expect_true(
            word === store_expect[b][a], $sformatf(
            "%s: store bank %0d word %0d is %h, hand value %h", what, b, a, word, store_expect[b][a]
            ));
      end
    end
  endtask

  // Tick until cond_fn-like condition expressed by the caller loop; helpers.
  task automatic expect_pin(int k, data_t value, string what);
    env.sb.checks++;
    if (tif.out_vec[k] !== value)
      env.sb.error($sformatf("%s: out_o[%0d] = %h, hand value %h", what, k, tif.out_vec[k], value));
  endtask

  // Raise a request in the coming cycle (cycle 0) and return its cycle.
  task automatic raise_request(bit bank, int entry, bit clear, output longint cycle0);
    env.stim.cfg_req = '{valid: 1'b1, bank: bank, entry_pc: 6'(entry), clear: clear};
    cycle0 = env.cyc;
    env.tick();
  endtask

  // Hand rule: after a switch in cycle 0, the first retirement is in cycle 9.
  task automatic expect_first_retire(longint cycle0, int pc, string what);
    ec_top_pkg::retire_log_t entry;
    env.sb.checks++;
    env.sb.checks++;
    if (env.sb.retirements_since(cycle0 + 4) == 0) begin
      env.sb.error($sformatf("%s: nothing retired after the switch of cycle %0d", what, cycle0));
    end else begin
      foreach (env.sb.ret_log[i]) begin
        if (env.sb.ret_log[i].cycle >= cycle0 + 4) begin
          entry = env.sb.ret_log[i];
          break;
        end
      end
      if (entry.cycle != cycle0 + 9 || entry.pc != pc)
        env.sb.error($sformatf(
                     "%s: first retirement pc %0d in switch cycle %0d, hand value pc %0d cycle 9",
                     what,
                     entry.pc,
                     entry.cycle - cycle0,
                     pc
                     ));
    end
  endtask

  // --------------------------------------------------------------------------
  // A zero-result branch to itself, looping, then switched away
  // --------------------------------------------------------------------------
  task automatic test_branch_self();
    instr_t p0[ec_top_pkg::PROG_WORDS];
    instr_t p1[ec_top_pkg::PROG_WORDS];
    longint t0;
    longint c0;
    longint last;
    int loops;
    fill(p0);
    fill(p1);
    p0[0] = op(0, F_LDI, 1, 0, 12'h123);
    p0[1] = op(0, F_ADD, out_a(0), 1, 1);
    p0[2] = op(2, F_LDI, 2, 0, 0);  // R2 = 0: zero, branch to itself
    p1[0] = op(0, F_ADD, out_a(1), 1, 2);  // R1 kept by a switch without clear
    p1[1] = op(0, F_ADD, out_a(2), 2, 5);
    p1[2] = op(2, F_AND, 3, 1, 0);  // zero again: a second self-loop
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p1);
    for (int phase = 0; phase < 5; phase++) begin
      t0 = env.cyc;
      env.switch_to(1'b0, 0, 1'b1);
      env.run_cycles(40 + phase);
      env.sb.expect_retired(1, out_a(0), 16'h0124, t0, "branch_self OUT0");
      expect_pin(0, 16'h0124, "branch_self OUT0");
      // Every turn of the self-loop retires five cycles after the last.
      loops = 0;
      last  = -1;
      foreach (env.sb.ret_log[i]) begin
        if (env.sb.ret_log[i].cycle > t0 && env.sb.ret_log[i].pc == 2) begin
          env.sb.checks++;
          if (last >= 0 && env.sb.ret_log[i].cycle != last + 5)
            env.sb.error($sformatf(
                         "self-loop turn at cycle %0d, previous %0d: hand spacing 5",
                         env.sb.ret_log[i].cycle,
                         last
                         ));
          last = env.sb.ret_log[i].cycle;
          loops++;
        end
      end
      env.sb.expect_true(loops >= 5, $sformatf(
                         "self-loop turned %0d times, expected at least 5", loops));
      raise_request(1'b1, 0, 1'b0, c0);
      while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
      env.stim.cfg_req.valid = 1'b0;
      env.run_cycles(30);
      expect_first_retire(c0, 0, "branch_self switch away");
      env.sb.expect_retired(0, out_a(1), 16'h0125, c0, "branch_self OUT1 after switch");
      env.sb.expect_retired(1, out_a(2), 16'h0005, c0, "branch_self OUT2 after switch");
      expect_pin(1, 16'h0125, "branch_self OUT1");
    end
  endtask

  // --------------------------------------------------------------------------
  // OUT writes in the four squashed slots never reach out_o
  // --------------------------------------------------------------------------
  task automatic test_squash_out();
    instr_t p0 [ec_top_pkg::PROG_WORDS];
    longint t0;
    fill(p0);
    p0[0]  = op(8, F_LDI, 0, 0, 0);  // zero: taken to 8
    p0[1]  = op(0, F_LDI, out_a(3), 0, 12'h111);  // squashed in RT
    p0[2]  = op(0, F_LDI, out_a(3), 0, 12'h222);  // squashed in P2
    p0[3]  = op(0, F_LDI, out_a(4), 0, 12'h333);  // squashed in P3
    p0[4]  = op(0, F_LDI, out_a(5), 0, 12'h444);  // squashed in EX
    p0[8]  = op(0, F_ADD, out_a(7), out_a(3), 1);  // OUT3 still holds SAFE_OUT[3]
    p0[9]  = op(0, F_LDI, 1, 0, 7);
    p0[10] = op(0, F_LDI, 0, 0, 0);  // zero: back to 0
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p0);
    t0 = env.cyc;
    env.switch_to(1'b0, 0, 1'b1);
    for (int i = 0; i < 200; i++) begin
      env.tick();
      for (int k = 3; k <= 5; k++) expect_pin(k, safe(k), "squashed OUT write reached out_o");
    end
    env.sb.expect_retired(8, out_a(7), safe(3) + 16'h1, t0, "squash_out OUT7 = OUT3 + 1");
    expect_pin(7, safe(3) + 16'h1, "squash_out OUT7");
    foreach (env.sb.ret_log[i]) begin
      if (env.sb.ret_log[i].cycle > t0) begin
        env.sb.checks++;
        if (env.sb.ret_log[i].pc >= 1 && env.sb.ret_log[i].pc <= 4)
          env.sb.error(
              $sformatf(
              "squashed pc %0d retired in cycle %0d", env.sb.ret_log[i].pc, env.sb.ret_log[i].cycle
              ));
      end
    end
    env.sb.expect_true(env.cov.get("out_write_squashed_in_rt") > 0, "no OUT write squashed in RT");
  endtask

  // --------------------------------------------------------------------------
  // A switch requested in the cycle a branch resolves, and 1 to 4 cycles
  // before it: the load overrides the branch
  // --------------------------------------------------------------------------
  task automatic test_switch_on_branch();
    instr_t p0[ec_top_pkg::PROG_WORDS];
    instr_t p1[ec_top_pkg::PROG_WORDS];
    longint c0;
    int waited;
    int unsigned covered_before;
    fill(p0);
    fill(p1);
    p0[0]  = op(0, F_LDI, 1, 0, 7);
    p0[1]  = op(0, F_ADD, out_a(0), 1, 0);
    p0[2]  = op(10, F_AND, 2, 1, 0);  // zero: taken to 10
    p0[3]  = op(0, F_LDI, out_a(1), 0, 12'h0AA);
    p0[4]  = op(0, F_LDI, out_a(2), 0, 12'h0BB);
    p0[10] = op(0, F_ADD, out_a(3), 1, 1);
    p0[11] = op(2, F_LDI, 3, 0, 0);  // zero: taken back to 2
    p1[5]  = op(0, F_ADD, out_a(4), 1, 12'h010);
    p1[6]  = op(6, F_LDI, 4, 0, 0);
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p1);
    for (int k = -1; k <= 4; k++) begin
      for (int clr = 0; clr < 2; clr++) begin
        env.switch_to(1'b0, 0, 1'b1);
        env.run_cycles(20 + k + clr);
        waited = 0;
        while (waited < 40 && !(k < 0 ? env.model.br_taken_cycle == env.cyc - 1 : env.model.br_at(
            env.cyc, k
        ))) begin
          env.tick();
          waited++;
        end
        env.sb.expect_true(waited < 40, $sformatf("no branch found to align the switch (k %0d)", k
                           ));
        covered_before = env.cov.get("switch_during_branch_resolve");
        raise_request(1'b1, 5, 1'(clr), c0);
        while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
        env.stim.cfg_req.valid = 1'b0;
        env.run_cycles(20);
        expect_first_retire(c0, 5, $sformatf("switch with branch in cycle %0d", k));
        env.sb.expect_retired(5, out_a(4), (clr != 0) ? 16'h0010 : 16'h0017, c0, $sformatf(
                              "switch with branch in cycle %0d, clear %0d", k, clr));
        if (k >= 0)
          env.sb.expect_true(env.cov.get("switch_during_branch_resolve") == covered_before + 1,
                             $sformatf("branch in switch cycle %0d not seen by the bench", k));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // A read and a write of one register in the same cycle, and the bypass order
  // --------------------------------------------------------------------------
  task automatic test_same_cycle_rw();
    instr_t p0 [ec_top_pkg::PROG_WORDS];
    longint t0;
    fill(p0);
    p0[0]  = op(0, F_LDI, 3, 0, 12'h011);
    p0[1]  = op(0, F_LDI, 4, 0, 12'h022);
    p0[2]  = op(0, F_LDI, 5, 0, 12'h033);
    p0[3]  = op(0, F_ADD, 6, 3, 12'h100);  // RT writes R3 in this cycle
    p0[4]  = op(0, F_ADD, 7, 3, 12'h200);  // register file, written last cycle
    p0[5]  = op(0, F_ADD, 3, 3, 1);  // reads and writes R3
    p0[6]  = op(0, F_ADD, 3, 3, 1);  // distance one, chained
    p0[7]  = op(0, F_ADD, 3, 3, 1);
    p0[8]  = op(0, F_LDI, 8, 0, 12'h0A1);
    p0[9]  = op(0, F_LDI, 8, 0, 12'h0A2);
    p0[10] = op(0, F_LDI, 8, 0, 12'h0A3);
    p0[11] = op(0, F_ADD, 9, 8, 0);  // three writers in flight: newest wins
    p0[12] = op(0, F_LDI, 10, 0, 12'h0B1);
    p0[13] = op(0, F_LDI, 11, 0, 12'h0C1);
    p0[14] = op(0, F_ADD, 12, 10, 0);  // P2
    p0[15] = op(0, F_LDI, out_a(2), 0, 12'h005);
    p0[16] = op(0, F_LDI, 13, 0, 1);
    p0[17] = op(0, F_LDI, 14, 0, 2);
    p0[18] = op(0, F_ADD, out_a(3), out_a(2), 12'h030);  // OUT2 retiring now
    p0[19] = op(0, F_ADD, 1, 8, 0);
    p0[20] = op(20, F_LDI, 0, 0, 0);
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p0);
    for (int pass = 0; pass < 2; pass++) begin
      t0 = env.cyc;
      env.switch_to(1'(pass), 0, 1'(pass == 0));
      env.run_cycles(40);
      env.sb.expect_retired(3, 6, 16'h0111, t0, "RT bypass, same-cycle write");
      env.sb.expect_retired(4, 7, 16'h0211, t0, "register file after write");
      env.sb.expect_retired(5, 3, 16'h0012, t0, "read-modify-write R3");
      env.sb.expect_retired(7, 3, 16'h0014, t0, "chained R3");
      env.sb.expect_retired(11, 9, 16'h00A3, t0, "newest of three writers");
      env.sb.expect_retired(14, 12, 16'h00B1, t0, "P2 bypass");
      env.sb.expect_retired(18, out_a(3), 16'h0035, t0, "OUT read while it retires");
      env.sb.expect_retired(19, 1, 16'h00A3, t0, "register file value");
      expect_pin(2, 16'h0005, "OUT2");
      expect_pin(3, 16'h0035, "OUT3");
    end
  endtask

  // --------------------------------------------------------------------------
  // A write to an IN address is discarded; a read of it sees the input sample
  // --------------------------------------------------------------------------
  function automatic data_t counter_input(int k, longint cycle);
    return data_t'(16'h1000 * (k + 1)) + data_t'(cycle[11:0]) + 16'h1;
  endfunction

  task automatic test_in_write_read();
    instr_t p0[ec_top_pkg::PROG_WORDS];
    longint t0;
    ec_top_pkg::retire_log_t entry;
    fill(p0);
    p0[0] = op(0, F_LDI, in_a(2), 0, 12'h077);  // discarded write
    p0[1] = op(0, F_ADD, 1, in_a(2), 0);
    p0[2] = op(0, F_ADD, 2, in_a(2), 0);
    p0[3] = op(0, F_ADD, 3, in_a(2), 0);
    p0[4] = op(0, F_ADD, 4, in_a(2), 0);
    p0[5] = op(8, F_LDI, in_a(5), 0, 0);  // zero result to an IN address: still branches
    p0[6] = op(0, F_LDI, out_a(0), 0, 12'h099);
    p0[8] = op(0, F_ADD, out_a(1), in_a(5), 12'h010);
    p0[9] = op(0, F_ADD, out_a(2), 1, 0);
    p0[10] = op(10, F_LDI, 0, 0, 0);
    env.in_mode = ec_top_pkg::IN_COUNTER;
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p0);
    t0 = env.cyc;
    env.switch_to(1'b0, 0, 1'b1);
    env.run_cycles(40);
    env.sb.expect_retired(0, in_a(2), 16'h0077, t0, "write to IN2 retires with its result");
    // Operand of an instruction fetched in cycle f is in_i of cycle f - 1.
    for (int pc = 1; pc <= 4; pc++) begin
      env.sb.checks++;
      if (!env.sb.find_retire(pc, t0, entry)) begin
        env.sb.error($sformatf("IN read at pc %0d never retired", pc));
      end else if (entry.wd !== counter_input(2, entry.cycle - 4)) begin
        env.sb.error($sformatf(
                     "IN2 read at pc %0d: got %h, hand value %h (in_i of cycle %0d)",
                     pc,
                     entry.wd,
                     counter_input(
                         2, entry.cycle - 4
                     ),
                     entry.cycle - 4
                     ));
      end
    end
    env.sb.checks++;
    if (!env.sb.find_retire(8, t0, entry)) env.sb.error("pc 8 never retired after the IN5 branch");
    else if (entry.wd !== counter_input(5, entry.cycle - 4) + 16'h10)
      env.sb.error($sformatf("OUT1 = IN5 + 0x10: got %h", entry.wd));
    foreach (env.sb.ret_log[i]) begin
      if (env.sb.ret_log[i].cycle > t0) begin
        env.sb.checks++;
        if (env.sb.ret_log[i].pc == 6)
          env.sb.error("pc 6 retired after a taken branch writing IN5");
      end
    end
    expect_pin(0, safe(0), "squashed OUT0");
    env.in_mode = ec_top_pkg::IN_RANDOM;
  endtask

  // --------------------------------------------------------------------------
  // Writes aimed at the active bank and at a pending switch's bank
  // --------------------------------------------------------------------------
  task automatic test_guard();
    instr_t p0[ec_top_pkg::PROG_WORDS];
    instr_t p1[ec_top_pkg::PROG_WORDS];
    instr_t garbage;
    longint t0;
    longint c0;
    int unsigned err_before;
    int unsigned err_now;
    fill(p0);
    fill(p1);
    garbage = op(40, F_LDI, out_a(7), 0, 12'hBAD);
    p0[0] = op(0, F_LDI, 1, 0, 12'h010);
    p0[1] = op(0, F_ADD, out_a(0), 1, 1);
    p0[2] = op(0, F_ADD, out_a(1), 1, 2);
    p0[3] = op(0, F_ADD, out_a(2), 1, 3);
    p0[4] = op(0, F_LDI, 0, 0, 0);
    p1[0] = op(0, F_LDI, 2, 0, 12'h020);
    p1[1] = op(0, F_ADD, out_a(3), 2, 1);
    p1[2] = op(0, F_ADD, out_a(4), 2, 2);
    p1[3] = op(0, F_ADD, out_a(5), 2, 3);
    p1[4] = op(0, F_LDI, 0, 0, 0);
    // Before the first switch both banks are writable.
    err_before = env.sb.prog_err_pulses;
    env.write_word(1'b0, 1, garbage);
    env.write_word(1'b1, 1, garbage);
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p1);
    env.run_cycles(2);
    env.sb.expect_true(env.sb.prog_err_pulses == err_before, "prog_err_o before the first switch");
    t0 = env.cyc;
    env.switch_to(1'b0, 0, 1'b1);
    env.run_cycles(10);
    // Active bank: five dropped writes over the running program.
    err_before = env.sb.prog_err_pulses;
    for (int a = 0; a < 5; a++) env.write_word(1'b0, a, garbage);
    env.run_cycles(30);
    env.sb.expect_true(
        env.sb.prog_err_pulses == err_before + 5, $sformatf(
        "prog_err_o pulses %0d for 5 writes to the active bank", env.sb.prog_err_pulses - err_before
        ));
    t0 = env.cyc - 20;
    env.sb.expect_retired(1, out_a(0), 16'h0011, t0, "active bank unchanged, pc 1");
    env.sb.expect_retired(2, out_a(1), 16'h0012, t0, "active bank unchanged, pc 2");
    env.sb.expect_retired(3, out_a(2), 16'h0013, t0, "active bank unchanged, pc 3");
    // Switch to bank 1: a write in cycle 0 lands, writes in cycles 1 to 5 to
    // the pending bank and to the still active bank are dropped, a write in
    // cycle 6 to the new active bank is dropped, bank 0 is writable again.
    err_before = env.sb.prog_err_pulses;
    env.stim.prog_req = '{
        valid: 1'b1,
        bank: 1'b1,
        addr: 6'd3,
        data: op(0, F_ADD, out_a(5), 2, 7)
    };
    raise_request(1'b1, 0, 1'b0, c0);
    for (int cyc_in = 1; cyc_in <= 5; cyc_in++) begin
      env.stim.prog_req = '{
          valid: 1'b1,
          bank: 1'(cyc_in > 3 ? 0 : 1),
          addr: 6'(cyc_in - 1),
          data: garbage
      };
      env.tick();
    end
    env.stim.prog_req = '{valid: 1'b1, bank: 1'b1, addr: 6'd1, data: garbage};
    env.tick();
    env.stim.prog_req = '{
        valid: 1'b1,
        bank: 1'b0,
        addr: 6'd2,
        data: op(0, F_ADD, out_a(1), 1, 9)
    };
    env.tick();
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(40);
    err_now = env.sb.prog_err_pulses;
    env.sb.expect_true(
        err_now == err_before + 6, $sformatf(
        "prog_err_o pulses %0d for 6 guarded writes around a switch", err_now - err_before));
    env.sb.expect_retired(1, out_a(3), 16'h0021, c0, "pending bank unchanged, pc 1");
    env.sb.expect_retired(2, out_a(4), 16'h0022, c0, "pending bank unchanged, pc 2");
    env.sb.expect_retired(3, out_a(5), 16'h0027, c0, "cycle-0 write landed, pc 3");
    t0 = env.cyc;
    env.switch_to(1'b0, 0, 1'b0);
    env.run_cycles(40);
    env.sb.expect_retired(1, out_a(0), 16'h0011, t0, "bank 0 after the switch back, pc 1");
    env.sb.expect_retired(2, out_a(1), 16'h0019, t0, "bank 0 write after its release, pc 2");
    env.sb.expect_retired(3, out_a(2), 16'h0013, t0, "bank 0 after the switch back, pc 3");
    expect_pin(7, safe(7), "garbage word never ran");
  endtask

  // --------------------------------------------------------------------------
  // Fields changing while a request is pending, valid dropped early, valid
  // re-raised at once
  // --------------------------------------------------------------------------
  task automatic test_cfg_change();
    instr_t p0 [ec_top_pkg::PROG_WORDS];
    instr_t p1 [ec_top_pkg::PROG_WORDS];
    longint c0;
    longint c1;
    fill(p0);
    fill(p1);
    p0[0]  = op(0, F_LDI, 1, 0, 3);
    p0[1]  = op(1, F_LDI, 0, 0, 0);
    p1[4]  = op(0, F_ADD, out_a(0), 1, 12'h040);
    p1[5]  = op(5, F_LDI, 0, 0, 0);
    p1[9]  = op(0, F_ADD, out_a(1), 1, 12'h090);
    p1[10] = op(10, F_LDI, 0, 0, 0);
    p1[20] = op(0, F_ADD, out_a(2), 1, 12'h020);
    p1[21] = op(21, F_LDI, 0, 0, 0);
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p1);
    env.switch_to(1'b0, 0, 1'b1);
    env.run_cycles(20);
    // Fields change every cycle while pending and while acknowledged.
    raise_request(1'b1, 4, 1'b0, c0);
    for (int i = 1; i <= 8; i++) begin
      env.stim.cfg_req = '{
          valid: 1'b1,
          bank: 1'(i % 2 == 1 ? 0 : 1),
          entry_pc: 6'(i % 2 == 1 ? 9 : 20),
          clear: 1'(i % 2)
      };
      env.tick();
      if (i == 6) env.sb.expect_true(env.last_obs.cfg_ack === 1'b1, "cfg_ack_o in cycle 6");
      if (i < 6)
        env.sb.expect_true(env.last_obs.cfg_ack === 1'b0, $sformatf("cfg_ack_o in cycle %0d", i));
    end
    env.sb.expect_true(env.last_obs.cfg_ack === 1'b1, "cfg_ack_o held while valid is high");
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(25);
    expect_first_retire(c0, 4, "captured entry 4 despite field changes");
    env.sb.expect_retired(4, out_a(0), 16'h0043, c0, "captured bank, entry and no clear");
    // Valid dropped in cycle 2: ack high in cycle 6 only.
    raise_request(1'b1, 9, 1'b1, c0);
    env.tick();
    for (int i = 2; i <= 6; i++) begin
      env.stim.cfg_req = '{valid: 1'b0, bank: 1'b0, entry_pc: 6'd20, clear: 1'b0};
      env.tick();
    end
    env.sb.expect_true(env.last_obs.cfg_ack === 1'b1,
                       "cfg_ack_o in cycle 6 after valid fell early");
    // Re-raised at once in cycle 7: a new request, cycle 0 of the next switch.
    raise_request(1'b1, 20, 1'b0, c1);
    env.sb.expect_true(env.last_obs.cfg_ack === 1'b0,
                       "cfg_ack_o one cycle only after valid fell early");
    env.sb.expect_true(c1 == c0 + 7, "re-raise cycle");
    while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
    env.tick();
    env.sb.expect_true(env.last_obs.cfg_ack === 1'b1, "cfg_ack_o of the re-raised request");
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(12);
    env.sb.expect_retired(9, out_a(1), 16'h0090, c0, "switch with valid dropped early, cleared R1");
    env.sb.expect_retired(20, out_a(2), 16'h0020, c1, "re-raised request");
    expect_first_retire(c1, 20, "re-raised request");
    // Valid held past ack, low for exactly one cycle, raised again at once.
    raise_request(1'b1, 4, 1'b0, c0);
    while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
    env.tick();
    env.stim.cfg_req.valid = 1'b0;
    env.tick();
    env.sb.expect_true(env.last_obs.cfg_ack === 1'b1,
                       "cfg_ack_o still high in the cycle valid falls");
    raise_request(1'b0, 0, 1'b0, c1);
    env.sb.expect_true(env.last_obs.cfg_ack === 1'b0, "cfg_ack_o low the cycle after valid fell");
    env.sb.expect_true(c1 == c0 + 8, "request raised right after the handshake closed");
    env.run_cycles(6);
    env.sb.expect_true(env.last_obs.cfg_ack === 1'b1,
                       "cfg_ack_o of the request raised right after");
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(20);
    expect_first_retire(c1, 0, "request raised right after the previous one");
    // Valid low in cycle 3 only and high again before the ack: the request
    // was released, so ack is high in cycle 6 alone, and the valid still
    // high in cycle 7 is a new request with the fields then on the pins.
    raise_request(1'b1, 9, 1'b0, c0);
    env.run_cycles(2);
    env.stim.cfg_req.valid = 1'b0;
    env.tick();
    env.stim.cfg_req = '{valid: 1'b1, bank: 1'b1, entry_pc: 6'd20, clear: 1'b0};
    for (int i = 4; i <= 13; i++) begin
      env.tick();
      env.sb.expect_true(
          env.last_obs.cfg_ack === 1'(i == 6 || i == 13), $sformatf(
          "cfg_ack_o %b in cycle %0d of a request released in cycle 3", env.last_obs.cfg_ack, i));
    end
    env.sb.expect_true(env.model.cap_cycle == c0 + 7, "valid high after a one-cycle ack not taken");
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(25);
    env.sb.expect_retired(9, out_a(1), 16'h0093, c0, "released request still loaded, R1 kept");
    expect_first_retire(c0 + 7, 20, "request taken in the cycle after the one-cycle ack");
    env.sb.expect_retired(20, out_a(2), 16'h0023, c0 + 7, "second request, entry 20");
  endtask

  // --------------------------------------------------------------------------
  // A fault forced into one machine's register file
  // --------------------------------------------------------------------------
  // Set for the whole deliberate-upset window, from the upset to the
  // clearing switch: properties that say "no mismatch without an upset" are
  // to be disabled while it is high.
  bit deliberate_upset_window = 1'b0;

  // The bound proof twins (equal machines, no mismatch) stand down while a
  // deliberate upset is in one machine, and only then.
  always @(deliberate_upset_window) begin
    dut.u_check_sva.upset_expected = deliberate_upset_window;
    dut.u_pipe.u_pipe_sva.upset_expected = deliberate_upset_window;
    dut.u_top_ctrl_sva.upset_expected = deliberate_upset_window;
    dut.u_switch_a.u_switch_sva.upset_expected = deliberate_upset_window;
    dut.u_switch_b.u_switch_sva.upset_expected = deliberate_upset_window;
  end

  // One bit of one register-file entry of one machine flips just after an
  // edge, as a single-event upset in that flop would: the flop array is
  // forced for one time step and released, and keeps the flipped value until
  // its next write. The array's own hold assertion (no change without a
  // write) then legitimately fails at the next edge, so assertions are off
  // for exactly that one edge; Verilator applies $assertoff to every scope,
  // not only to the array named, so the window is kept to that edge.
  task automatic force_register_upset(bit in_shadow, int slot, int bit_index,
                                      output longint upset_cycle);
    ec_pkg::rf_vec_t entries_before;
    ec_pkg::rf_vec_t entries_upset;
    ec_pkg::rf_vec_t entries_after;
    @(posedge tif.clk);
    #1;
    upset_cycle = env.cyc;
    entries_before = in_shadow ? dut.u_shadow.u_rf.mem_q : dut.u_pipe.u_rf.mem_q;
    entries_upset = entries_before;
    entries_upset[slot][bit_index] = !entries_upset[slot][bit_index];
    if (in_shadow) begin
      $assertoff(0, dut.u_shadow.u_rf);
      force dut.u_shadow.u_rf.mem_q = entries_upset;
      #1;
      release dut.u_shadow.u_rf.mem_q;
      entries_after = dut.u_shadow.u_rf.mem_q;
      env.model.upset_chk_reg(slot, entries_upset[slot]);
    end else begin
      $assertoff(0, dut.u_pipe.u_rf);
      force dut.u_pipe.u_rf.mem_q = entries_upset;
      #1;
      release dut.u_pipe.u_rf.mem_q;
      entries_after = dut.u_pipe.u_rf.mem_q;
      env.model.upset_pipe_reg(slot, entries_upset[slot]);
    end
    env.sb.expect_true(entries_after == entries_upset, $sformatf(
                       "upset of entry %0d bit %0d did not take", slot, bit_index));
    env.tick();
    @(posedge tif.clk);
    #1;
    $asserton(0, dut);
  endtask

  // Inside the upset window: a switch without clear to bank 1, entry 3.
  task automatic non_clearing_switch_while_faulted(ec_pkg::fault_cause_t cause);
    longint c0;
    raise_request(1'b1, 3, 1'b0, c0);
    while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
    env.tick();
    env.sb.expect_true(env.last_obs.cfg_ack === 1'b1, "cfg_ack_o of the switch without clear");
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(30);
    env.sb.expect_true(tif.fault === 1'b1, "fault_o after a switch without clear");
    env.sb.expect_true(tif.fault_cause === cause, "fault_cause_o after a switch without clear");
    env.sb.expect_true(env.sb.retirements_since(c0) == 0,
                       "retirement after a switch without clear");
    env.sb.expect_true(tif.out_vec === ec_top_pkg::TB_SAFE_OUT,
                       "out_o after a switch without clear");
    env.sb.expect_true(dut.u_pipe.pc_q === 6'd3 && dut.u_pipe.bank_q === 1'b1,
                       "pc and bank not loaded by the switch without clear");
  endtask

  // The whole deliberate-upset window: upset, mismatch, fault, fetch stop,
  // a switch without clear that leaves the fault, a clearing switch that
  // resumes checked operation.
  task automatic fault_round(bit in_shadow, int slot, int bit_index, int bad_pc, int drained,
                             bit clear_at_once);
    longint m;
    longint t_upset;
    ec_top_pkg::retire_log_t entry;
    longint c0;
    int guard;
    ec_pkg::fault_cause_t cause;
    ec_pkg::pc_t held_pc;
    int unsigned n_after;
    deliberate_upset_window = 1'b1;
    env.sb.fault_allowed = 1'b1;
    env.model.first_mismatch_cycle = -1;
    // The first fetch to read the flipped entry is in the upset's cycle.
    force_register_upset(in_shadow, slot, bit_index, t_upset);
    t_upset = t_upset + longint'(ec_top_pkg::FILL_LATENCY);
    guard   = 0;
    while (!env.model.fault && guard < 40) begin
      env.tick();
      guard++;
    end
    m = env.model.first_mismatch_cycle;
    env.sb.expect_true(env.model.fault && m >= 0, "the upset never reached a retirement");
    env.run_cycles(8);
    held_pc = dut.u_pipe.pc_q;
    env.run_cycles(22);
    // Hand values: write data differs at the retirement of bad_pc; the slots
    // fetched up to that cycle still retire; then nothing, and pc holds.
    cause = '{switch_mismatch: 1'b0, pc_mismatch: 1'b0, wd_mismatch: 1'b1, wa_mismatch: 1'b0};
    env.sb.expect_true(tif.fault === 1'b1, "fault_o after the upset");
    env.sb.expect_true(tif.fault_cause === cause, $sformatf(
                       "fault_cause_o %b, hand value 0010", tif.fault_cause));
    env.sb.expect_true(tif.out_vec === ec_top_pkg::TB_SAFE_OUT, "out_o at SAFE_OUT while faulted");
    env.sb.expect_true(dut.u_pipe.pc_q === held_pc, "pc moved while fetch is stopped by the fault");
    env.sb.checks++;
    if (!env.sb.find_first_retire(bad_pc, t_upset, entry) || entry.cycle != m) begin
      env.sb.error($sformatf(
                   "mismatch in cycle %0d is not the first retirement of pc %0d", m, bad_pc));
    end
    n_after = env.sb.retirements_since(m + 1);
    env.sb.expect_true(n_after == drained, $sformatf(
                       "%0d retirements after the mismatch, hand value %0d", n_after, drained));
    env.sb.expect_true(env.sb.retirements_since(m + 4) == 0,
                       "retirement after the drain of a fault");
    // A switch without clear acknowledges, loads pc and bank, and leaves
    // the fault and the fetch stop; or the clearing switch comes at once,
    // with the checker's PC still behind where the fault stopped it.
    if (!clear_at_once) non_clearing_switch_while_faulted(cause);
    // A clearing switch resumes checked operation.
    raise_request(1'b0, 0, 1'b1, c0);
    while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
    env.tick();
    env.sb.expect_true(env.last_obs.fault === 1'b0, "fault_o cleared by the clearing load");
    env.sb.expect_true(env.last_obs.cause === 4'b0000,
                       "fault_cause_o cleared by the clearing load");
    env.sb.fault_allowed = 1'b0;
    deliberate_upset_window = 1'b0;
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(60);
    expect_first_retire(c0, 0, "resume after the clearing switch");
    env.sb.expect_true(env.sb.retirements_since(c0) > 10, "too few retirements after recovery");
    expect_pin(0, 16'h0101, "OUT0 after recovery");
    expect_pin(1, 16'h0003, "OUT1 after recovery");
    env.cov.hit("fault_and_recovery");
    if (cause == 4'b0010) env.cov.sample_fault(ec_top_pkg::CAUSE_WD);
  endtask

  task automatic test_fault();
    instr_t p0[ec_top_pkg::PROG_WORDS];
    fill(p0);
    p0[0] = op(0, F_LDI, 5, 0, 12'h100);
    p0[1] = op(0, F_LDI, 6, 0, 12'h001);
    p0[2] = op(0, F_ADD, 7, 5, 1);
    p0[3] = op(0, F_ADD, out_a(0), 7, 0);
    p0[4] = op(0, F_ADD, out_a(1), 6, 2);
    p0[5] = op(2, F_LDI, 8, 0, 0);  // zero: back to 2
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p0);
    env.switch_to(1'b0, 0, 1'b1);
    env.run_cycles(40);
    expect_pin(0, 16'h0101, "OUT0 before the upset");
    expect_pin(1, 16'h0003, "OUT1 before the upset");
    // Checker R5 bit 8 flips (0x100 to 0): R7 = R5 + 1 disagrees at pc 2.
    fault_round(1'b1, 5, 8, 2, 3, 1'b0);
    // Pipeline R6 bit 2 flips (1 to 5): OUT1 = R6 + 2 disagrees at pc 4.
    fault_round(1'b0, 6, 2, 4, 1, 1'b0);
    // The same upset, cleared at once: the checker's PC is left at pc 4
    // while the pipeline's virtual PC has gone on to 2.
    fault_round(1'b0, 6, 2, 4, 1, 1'b1);
    env.sb.expect_true(env.cov.get("clearing_switch_while_faulted") == 3, "three recoveries");
    env.sb.expect_true(env.cov.get("non_clearing_switch_while_faulted") == 2,
                       "two switches without clear while faulted");
  endtask

  // --------------------------------------------------------------------------
  // Reset in operation: while running, during a switch, during a load
  // --------------------------------------------------------------------------
  task automatic test_reset();
    instr_t p0 [ec_top_pkg::PROG_WORDS];
    instr_t p1 [ec_top_pkg::PROG_WORDS];
    longint t0;
    longint c0;
    fill(p0);
    fill(p1);
    p0[0] = op(0, F_LDI, 1, 0, 12'h042);
    p0[1] = op(0, F_ADD, out_a(0), 1, 0);
    p0[2] = op(0, F_ADD, out_a(1), out_a(1), 1);
    p0[3] = op(2, F_LDI, 0, 0, 0);
    p1[0] = op(0, F_ADD, out_a(2), 1, 1);
    p1[1] = op(1, F_LDI, 0, 0, 0);
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p1);
    env.switch_to(1'b0, 0, 1'b1);
    env.run_cycles(30);
    t0 = env.cyc;
    env.reset_pulse(2);
    env.run_cycles(40);
    env.sb.expect_true(env.sb.retirements_since(t0 + 1) == 0,
                       "retirement after reset before a switch");
    env.sb.expect_true(tif.out_vec === ec_top_pkg::TB_SAFE_OUT, "out_o after reset");
    // Registers were reset: R1 = 0, so OUT2 = 1.
    raise_request(1'b1, 0, 1'b0, c0);
    while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(20);
    expect_first_retire(c0, 0, "first switch after reset");
    env.sb.expect_retired(0, out_a(2), 16'h0001, c0, "register file reset");
    // Reset in the middle of a switch: the switch is lost.
    raise_request(1'b0, 0, 1'b1, c0);
    env.run_cycles(2);
    t0 = env.cyc;
    env.reset_pulse(1);
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(20);
    env.sb.expect_true(env.sb.retirements_since(t0 + 1) == 0,
                       "retirement after a reset during a switch");
    // Reset in the middle of a program load; both banks are writable after it.
    for (int a = 0; a < 20; a++) env.write_word(1'b1, a, p1[a]);
    env.reset_pulse(3);
    env.load_bank(1'b1, p0);
    env.load_bank(1'b0, p1);
    env.switch_to(1'b1, 0, 1'b0);
    env.run_cycles(30);
    env.sb.expect_retired(1, out_a(0), 16'h0042, env.cyc - 30, "program reloaded after reset");
  endtask

  // --------------------------------------------------------------------------
  // Program writes while the block is in reset: rst_ni low, and the two
  // release cycles before the synchronized reset rises. Each is dropped
  // without a prog_err_o pulse; a write in the first cycle out of reset
  // lands (the engine is halted, both banks writable).
  // --------------------------------------------------------------------------
  task automatic test_reset_write();
    instr_t p0[ec_top_pkg::PROG_WORDS];
    instr_t p1[ec_top_pkg::PROG_WORDS];
    instr_t garbage;
    instr_t late_word;
    longint t0;
    int unsigned err_before;
    fill(p0);
    fill(p1);
    garbage = op(40, F_LDI, out_a(7), 0, 12'hBAD);
    p0[0] = op(0, F_LDI, 1, 0, 12'h031);
    p0[1] = op(0, F_ADD, out_a(0), 1, 1);
    p0[2] = op(0, F_ADD, out_a(1), 1, 2);
    p0[3] = op(3, F_LDI, 0, 0, 0);  // zero: loops at 3
    p1[0] = op(0, F_LDI, 2, 0, 12'h041);
    p1[1] = op(0, F_ADD, out_a(2), 2, 1);
    p1[2] = op(0, F_ADD, out_a(3), 2, 2);  // replaced in the first cycle out of reset
    p1[3] = op(3, F_LDI, 0, 0, 0);
    late_word = op(0, F_ADD, out_a(3), 2, 12'h00F);
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p1);
    env.switch_to(1'b0, 0, 1'b1);
    env.run_cycles(30);
    expect_pin(0, 16'h0032, "reset_write OUT0 before the reset");
    err_before = env.sb.prog_err_pulses;
    env.writes_in_reset = 1'b1;
    // rst_ni falls in this cycle, before its closing edge: a write to the
    // running bank, which outside reset would pulse prog_err_o.
    env.stim.prog_req = '{valid: 1'b1, bank: 1'b0, addr: 6'd1, data: garbage};
    env.req_assert_reset = 1'b1;
    env.tick();
    // rst_ni low: writes to both banks.
    for (int i = 0; i < 3; i++) begin
      env.stim.prog_req = '{valid: 1'b1, bank: 1'(i % 2), addr: 6'(i), data: garbage};
      env.tick();
    end
    // rst_ni rises in this cycle; this edge and the next still see the
    // synchronized reset low.
    env.stim.prog_req = '{valid: 1'b1, bank: 1'b0, addr: 6'd2, data: garbage};
    env.req_release_reset = 1'b1;
    env.tick();
    env.stim.prog_req = '{valid: 1'b1, bank: 1'b1, addr: 6'd1, data: garbage};
    env.tick();
    // First cycle out of reset.
    env.stim.prog_req = '{valid: 1'b1, bank: 1'b1, addr: 6'd2, data: late_word};
    env.tick();
    env.writes_in_reset = 1'b0;
    env.run_cycles(3);
    env.sb.expect_true(
        env.sb.prog_err_pulses == err_before, $sformatf(
        "prog_err_o pulsed %0d times for writes in reset", env.sb.prog_err_pulses - err_before));
    // Hand values of the words aimed at in reset, and of the late write.
    for (int a = 0; a < 3; a++) begin
      env.sb.expect_true(dut.u_store.gen_bank[0].u_bank.mem_q[a] === p0[a], $sformatf(
                         "bank 0 word %0d changed by a write in reset", a));
      env.sb.expect_true(dut.u_store.gen_bank[1].u_bank.mem_q[a] === ((a == 2) ? late_word : p1[a]),
                         $sformatf("bank 1 word %0d: write in reset landed or late write lost", a));
    end
    t0 = env.cyc;
    env.switch_to(1'b0, 0, 1'b1);
    env.run_cycles(30);
    env.sb.expect_retired(1, out_a(0), 16'h0032, t0, "bank 0 pc 1 after writes in reset");
    env.sb.expect_retired(2, out_a(1), 16'h0033, t0, "bank 0 pc 2 after writes in reset");
    expect_pin(7, safe(7), "a word written in reset ran");
    t0 = env.cyc;
    env.switch_to(1'b1, 0, 1'b1);
    env.run_cycles(30);
    env.sb.expect_retired(1, out_a(2), 16'h0042, t0, "bank 1 pc 1 after writes in reset");
    env.sb.expect_retired(2, out_a(3), 16'h0050, t0, "write in the first cycle out of reset");
    expect_pin(3, 16'h0050, "OUT3 from the word written after reset");
  endtask

  // --------------------------------------------------------------------------
  // A late-resolving first stage of the reset synchronizer: in the cycle
  // after the first edge that sees rst_ni high, the first-stage flops of some
  // of its three chains are put back to 0, as a flop that resolved late
  // leaves them, so those chains release one edge later. One late chain is
  // outvoted by the 2-of-3 vote and the block leaves reset at the second
  // such edge; two or three move the release to the third, and the fourth
  // is then the first to sample cfg_req_i and to take a program write. The
  // write path follows the block: in every round a write one edge before
  // the first sampling edge is dropped without prog_err_o, and a write and
  // a switch request at that edge are taken.
  // --------------------------------------------------------------------------
  localparam int RST_CHAINS = 3;
  localparam int RST_STAGES = 2;

  // Source of the force that plants the late first stage; released in the
  // same time step, the flops keep it until their next edge.
  logic [RST_CHAINS-1:0][RST_STAGES-1:0] late_sync_value;

  task automatic late_release_round(bit [RST_CHAINS-1:0] late_mask,
                                    instr_t p1[ec_top_pkg::PROG_WORDS], instr_t garbage);
    instr_t landing;
    bit late;
    int reset_cycles;
    longint c0;
    longint t0;
    int unsigned err_before;
    string what;
    // The vote outvotes one late chain; two or more hold the block one
    // more cycle in reset.
    late = $countones(late_mask) >= 2;
    // Cycles in reset from the one in which rst_ni rises: their closing
    // edges sample nothing.
    reset_cycles = late ? 3 : 2;
    what = $sformatf("reset_late_release chains %b late", late_mask);
    landing = op(0, F_ADD, out_a(5), 2, 12'(12'h010 + 12'(late_mask)));
    err_before = env.sb.prog_err_pulses;
    env.req_assert_reset = 1'b1;
    env.tick();
    env.tick();
    env.writes_in_reset   = 1'b1;
    env.req_release_reset = 1'b1;
    // A write in each cycle in reset from the rise of rst_ni, each to its
    // own word of bank 1; the last is the one edge early.
    for (int k = 0; k < reset_cycles; k++) begin
      env.stim.prog_req = '{valid: 1'b1, bank: 1'b1, addr: 6'(1 + k), data: garbage};
      env.tick();
      if (k == 1) begin
        // Between the first and second edges that see rst_ni high: the
        // first edge has set every chain's first stage.
        late_sync_value = dut.u_rst_sync.sync_q;
        for (int chain = 0; chain < RST_CHAINS; chain++) begin
          env.sb.expect_true(late_sync_value[chain][0] === 1'b1, $sformatf(
                             "%s: chain %0d first stage not set by the first edge", what, chain));
          if (late_mask[chain]) late_sync_value[chain][0] = 1'b0;
        end
        force dut.u_rst_sync.sync_q = late_sync_value;
        release dut.u_rst_sync.sync_q;
        env.sb.expect_true(dut.u_rst_sync.sync_q === late_sync_value, $sformatf(
                           "%s: late first stage did not land", what));
        if (late) begin
          // The model holds the block one more release cycle (the env
          // reads rst_low_prev as a release cycle to come). The
          // synchronizer's own assertions check an ideal release after
          // STAGES edges, which a late first stage breaks by design; they
          // (and, as Verilator switches them all at once, every other
          // assertion) are off over the late edge.
          env.rst_low_prev = 1'b1;
          $assertoff(0, dut);
        end
      end
    end
    // The first edge that samples: a write to bank 1 and a clearing switch
    // to bank 0, whose cycle 0 this is.
    env.stim.prog_req = '{valid: 1'b1, bank: 1'b1, addr: 6'd4, data: landing};
    raise_request(1'b0, 0, 1'b1, c0);
    if (late) $asserton(0, dut);
    env.writes_in_reset = 1'b0;
    while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(20);
    env.sb.expect_true(env.sb.prog_err_pulses == err_before, $sformatf(
                       "%s: prog_err_o pulsed %0d times", what, env.sb.prog_err_pulses - err_before
                       ));
    for (int a = 1; a <= 3; a++) begin
      env.sb.expect_true(dut.u_store.gen_bank[1].u_bank.mem_q[a] === p1[a], $sformatf(
                         "%s: bank 1 word %0d changed by a write in reset", what, a));
    end
    env.sb.expect_true(dut.u_store.gen_bank[1].u_bank.mem_q[4] === landing, $sformatf(
                       "%s: write at the first sampling edge lost", what));
    expect_first_retire(c0, 0, $sformatf("%s: switch requested at the first sampling edge", what));
    env.sb.expect_retired(1, out_a(0), 16'h0032, c0, $sformatf("%s: bank 0 pc 1", what));
    // Run bank 1: the words aimed at in reset are unchanged, the word
    // written at the first sampling edge runs.
    t0 = env.cyc;
    env.switch_to(1'b1, 0, 1'b1);
    env.run_cycles(30);
    env.sb.expect_retired(1, out_a(2), 16'h0042, t0, $sformatf("%s: bank 1 pc 1", what));
    env.sb.expect_retired(2, out_a(3), 16'h0043, t0, $sformatf("%s: bank 1 pc 2", what));
    env.sb.expect_retired(3, out_a(4), 16'h0044, t0, $sformatf("%s: bank 1 pc 3", what));
    env.sb.expect_retired(4, out_a(5), 16'h0051 + 16'(late_mask), t0, $sformatf(
                          "%s: word written at the first sampling edge", what));
    expect_pin(7, safe(7), $sformatf("%s: a word written in reset ran", what));
  endtask

  task automatic test_reset_late_release();
    // Bank 0: OUT0 = 0x032, loops at 2. Bank 1: OUT2 to OUT5 = 0x042 to
    // 0x045, loops at 5; word 4 is replaced at each first sampling edge.
    load_reset_programs(12'h031, 1, 12'h041, 4);
    // No chain late, each one alone, each pair, all three.
    for (int mask = 0; mask < (1 << RST_CHAINS); mask++) begin
      late_release_round(RST_CHAINS'(mask), store_expect[1], garbage_word());
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset in every switch state: idle before the first switch, idle while
  // running, each drain cycle, load, acknowledge
  // --------------------------------------------------------------------------
  task automatic check_after_reset(string what);
    longint t0;
    longint c0;
    t0 = env.cyc;
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(20);
    env.sb.expect_true(env.sb.retirements_since(t0) == 0, $sformatf(
                       "%s: retirement after reset", what));
    env.sb.expect_true(tif.out_vec === ec_top_pkg::TB_SAFE_OUT, $sformatf(
                       "%s: out_o not SAFE_OUT after reset", what));
    env.sb.expect_true(tif.cfg_ack === 1'b0 && tif.fault === 1'b0, $sformatf(
                       "%s: cfg_ack_o or fault_o high after reset", what));
    // A switch without clear: R1 was reset to 0, so OUT1 = R1 + 5 = 5.
    raise_request(1'b1, 0, 1'b0, c0);
    while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(20);
    expect_first_retire(c0, 0, $sformatf("%s: first switch after reset", what));
    env.sb.expect_retired(0, out_a(1), 16'h0005, c0, $sformatf("%s: register file reset", what));
    env.sb.expect_retired(2, out_a(0), 16'h0022, c0, $sformatf("%s: program after reset", what));
  endtask

  task automatic test_reset_states();
    instr_t p0 [ec_top_pkg::PROG_WORDS];
    longint c0;
    fill(p0);
    p0[0] = op(0, F_ADD, out_a(1), 1, 5);
    p0[1] = op(0, F_LDI, 1, 0, 12'h021);
    p0[2] = op(0, F_ADD, out_a(0), 1, 1);
    p0[3] = op(3, F_LDI, 0, 0, 0);  // zero: loops at 3
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p0);
    // Halted: no switch since the last reset.
    env.sb.expect_true(!env.model.started, "reset_states: engine started before the first switch");
    env.reset_pulse(2);
    check_after_reset("reset while halted");
    // Running, no switch pending.
    env.run_cycles(7);
    env.sb.expect_true(env.model.sw_state == ec_top_pkg::ST_IDLE, "reset_states: not idle");
    env.reset_pulse(1);
    check_after_reset("reset while running");
    // Switch cycles 1 to 4 (drain), 5 (load), 6 and 7 (acknowledge, valid
    // held high).
    for (int k = 1; k <= 7; k++) begin
      env.switch_to(1'b0, 0, 1'b1);
      env.run_cycles(12);
      raise_request(1'b0, 2, 1'b1, c0);
      repeat (k - 1) env.tick();
      env.sb.expect_true(
          env.model.sw_state == (k <= 4 ? ec_top_pkg::ST_DRAIN :
                                                k == 5 ? ec_top_pkg::ST_LOAD : ec_top_pkg::ST_ACK),
          $sformatf("reset_states: wrong state in switch cycle %0d", k));
      env.reset_pulse(2);
      check_after_reset($sformatf("reset in switch cycle %0d", k));
    end
  endtask

  // --------------------------------------------------------------------------
  // A fault of each cause, from a deliberate upset in one flop: the RT
  // slot's write address or data, the checker's PC, a switch copy's state.
  // The model does not follow these upsets, so its checks stand down from
  // the upset to the reset that ends each case; the checks are hand values.
  // Then either machine's bank select in each drain cycle of a clearing
  // switch, which the model does follow (recover_with_one_clear below).
  // --------------------------------------------------------------------------
  localparam int FIRST_FILLER_PC = 8;

  task automatic upset_for_cause(int cause);
    ec_pkg::pipe_slot_t slot;
    ec_pkg::pc_t pc_value;
    ec_pkg::switch_status_t status;
    ec_pkg::fault_cause_t expected;
    bit took;
    expected = ec_pkg::fault_cause_t'(4'(1) << cause);
    deliberate_upset_window = 1'b1;
    env.check_enable = 1'b0;
    @(posedge tif.clk);
    #1;
    $assertoff(0, dut);
    case (cause)
      ec_top_pkg::CAUSE_WA, ec_top_pkg::CAUSE_WD: begin
        slot = dut.u_pipe.rt_q;
        env.sb.expect_true(slot.valid === 1'b1 && dut.u_pipe.br_taken_q === 1'b0,
                           "fault_causes: RT slot not retiring at the upset");
        if (cause == ec_top_pkg::CAUSE_WA) slot.wa[0] = !slot.wa[0];
        else slot.wd[3] = !slot.wd[3];
        force dut.u_pipe.rt_q = slot;
        #1;
        release dut.u_pipe.rt_q;
        took = dut.u_pipe.rt_q === slot;
      end
      ec_top_pkg::CAUSE_PC: begin
        // The checker's PC moves between two filler words: same write
        // address and data, so only the PC compare can see it.
        pc_value = dut.u_shadow.pc_q ^ ec_pkg::pc_t'(4);
        env.sb.expect_true(dut.u_shadow.pc_q >= ec_pkg::pc_t'(FIRST_FILLER_PC),
                           "fault_causes: checker PC not in the filler words");
        force dut.u_shadow.pc_q = pc_value;
        #1;
        release dut.u_shadow.pc_q;
        took = dut.u_shadow.pc_q === pc_value;
      end
      default: begin
        status = dut.u_switch_a.status_q;
        env.sb.expect_true(status.state == ec_pkg::SW_IDLE, "fault_causes: switch copy A not idle");
        status.entry_pc[0] = !status.entry_pc[0];
        force dut.u_switch_a.status_q = status;
        #1;
        release dut.u_switch_a.status_q;
        took = dut.u_switch_a.status_q === status;
      end
    endcase
    env.sb.expect_true(took, $sformatf("fault_causes: upset for cause %0d did not take", cause));
    // The mismatching cycle: the fault latches at its closing edge; a
    // switch-copy difference also raises fault_o at once (live compare).
    env.tick();
    env.sb.expect_true(env.last_obs.fault === 1'(cause == ec_top_pkg::CAUSE_SWITCH), $sformatf(
                       "fault_causes: fault_o %b in the upset's cycle", env.last_obs.fault));
    @(posedge tif.clk);
    #1;
    $asserton(0, dut);
    env.tick();
    env.sb.expect_true(env.last_obs.fault === 1'b1 && env.last_obs.cause === expected, $sformatf(
                       "fault_causes: fault_o %b cause %b in the next cycle, hand value 1, %b",
                       env.last_obs.fault,
                       env.last_obs.cause,
                       expected
                       ));
    // The output ports' commit stage: SAFE_OUT two cycles after the mismatch.
    env.tick();
    env.sb.expect_true(env.last_obs.out_vec === ec_top_pkg::TB_SAFE_OUT,
                       "fault_causes: out_o not SAFE_OUT two cycles after the mismatch");
    env.run_cycles(12);
    env.sb.expect_true(
        env.last_obs.fault === 1'b1 && env.last_obs.cause === expected &&
                       env.last_obs.out_vec === ec_top_pkg::TB_SAFE_OUT &&
                       env.last_obs.retire.valid === 1'b0,
        $sformatf("fault_causes: cause %b not held with outputs safe and fetch stopped", expected));
    if (env.last_obs.cause === expected) env.cov.sample_fault(cause);
    end_upset_with_reset();
  endtask

  // Reset ends a deliberate upset; the model checks again from the reset
  // cycle on.
  task automatic end_upset_with_reset();
    env.req_assert_reset = 1'b1;
    env.tick();
    env.check_enable = 1'b1;
    env.tick();
    env.req_release_reset = 1'b1;
    env.tick();
    env.tick();
    env.stim.cfg_req.valid  = 1'b0;
    deliberate_upset_window = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Upsets that leave a difference in place until the next load: one
  // machine's bank select, or one switch copy's started flag (written only
  // at a load). Each is flagged at once, and neither is counted in the load
  // cycle of both copies, so ONE clearing switch ends the fault: fault_o and
  // fault_cause_o are 0 from its acknowledge on and the new program runs.
  // The model follows these upsets (it holds both bank selects and both
  // copies' started flags), so its cycle-by-cycle checks stay on; the hand
  // values are checked as well.
  // --------------------------------------------------------------------------
  function automatic string recovery_name(int kind);
    case (kind)
      ec_top_pkg::RECOVER_PIPE_BANK: return "pipeline bank select";
      ec_top_pkg::RECOVER_CHECKER_BANK: return "checker bank select";
      ec_top_pkg::RECOVER_STARTED_A: return "switch copy A started flag";
      default: return "switch copy B started flag";
    endcase
  endfunction

  // The flip itself, just after an edge, and the same flip in the model.
  task automatic flip_for_recovery(int kind, output bit took);
    logic bank_value;
    ec_pkg::switch_status_t status;
    case (kind)
      ec_top_pkg::RECOVER_PIPE_BANK: begin
        bank_value = !dut.u_pipe.bank_q;
        force dut.u_pipe.bank_q = bank_value;
        #1;
        release dut.u_pipe.bank_q;
        took = dut.u_pipe.bank_q === bank_value;
        env.model.upset_bank(1'b0);
      end
      ec_top_pkg::RECOVER_CHECKER_BANK: begin
        bank_value = !dut.u_shadow.bank_q;
        force dut.u_shadow.bank_q = bank_value;
        #1;
        release dut.u_shadow.bank_q;
        took = dut.u_shadow.bank_q === bank_value;
        env.model.upset_bank(1'b1);
      end
      ec_top_pkg::RECOVER_STARTED_A: begin
        status = dut.u_switch_a.status_q;
        status.started = !status.started;
        force dut.u_switch_a.status_q = status;
        #1;
        release dut.u_switch_a.status_q;
        took = dut.u_switch_a.status_q === status;
        env.model.upset_started(0);
      end
      default: begin
        status = dut.u_switch_b.status_q;
        status.started = !status.started;
        force dut.u_switch_b.status_q = status;
        #1;
        release dut.u_switch_b.status_q;
        took = dut.u_switch_b.status_q === status;
        env.model.upset_started(1);
      end
    endcase
  endtask

  // when: WHEN_RUNNING (the caller has the program running; the clearing
  // switch follows the fault), WHEN_DRAIN (the flip lands in drain cycle
  // drain_cycle of the clearing switch) or WHEN_LOAD (the flip lands in the
  // load cycle of a clearing switch to bank 0 with no fault latched: it is
  // a mismatch there, so that switch acknowledges with the fault set and
  // the next clearing switch ends it; a write to the idle bank 1 in that
  // cycle is dropped with prog_err_o for a bank flip, which the fault
  // reports). The clearing switch that ends the fault goes to bank 1 entry
  // 0, whose program writes out_value to OUT out_k at pc 1.
  task automatic recover_with_one_clear(int kind, int when, int drain_cycle, int out_k,
                                        data_t out_value);
    longint c0;
    longint t_upset;
    bit took;
    bit copy_kind;
    bit cause_ok;
    bit checker_retires;
    ec_pkg::fault_cause_t first_cause;
    string what;
    ec_pkg::fault_cause_t expected;
    copy_kind = kind == ec_top_pkg::RECOVER_STARTED_A || kind == ec_top_pkg::RECOVER_STARTED_B;
    expected = '{
        switch_mismatch: copy_kind,
        pc_mismatch: !copy_kind,
        wd_mismatch: 1'b0,
        wa_mismatch: 1'b0
    };
    deliberate_upset_window = 1'b1;
    env.sb.fault_allowed = 1'b1;
    c0 = -1;
    if (when == ec_top_pkg::WHEN_DRAIN) begin
      raise_request(1'b1, 0, 1'b1, c0);
      repeat (drain_cycle - 1) env.tick();
    end else if (when == ec_top_pkg::WHEN_LOAD) begin
      raise_request(1'b0, 0, 1'b1, c0);
      repeat (ec_top_pkg::DRAIN_CYCLES) env.tick();
    end
    @(posedge tif.clk);
    #1;
    t_upset = env.cyc;
    case (when)
      ec_top_pkg::WHEN_DRAIN:
      what = $sformatf("%s upset in drain cycle %0d", recovery_name(kind), drain_cycle);
      ec_top_pkg::WHEN_LOAD:
      what = $sformatf("%s upset in the load cycle, no fault latched", recovery_name(kind));
      default: what = $sformatf("%s upset while running (cycle %0d)", recovery_name(kind), t_upset);
    endcase
    if (when == ec_top_pkg::WHEN_DRAIN)
      env.sb.expect_true(env.model.sw_state == ec_top_pkg::ST_DRAIN, $sformatf(
                         "%s: not in the drain", what));
    else if (when == ec_top_pkg::WHEN_LOAD)
      env.sb.expect_true(env.model.sw_state == ec_top_pkg::ST_LOAD && !env.model.fault, $sformatf(
                         "%s: not in a load cycle without a fault", what));
    else
      env.sb.expect_true(env.model.sw_state == ec_top_pkg::ST_IDLE && env.model.fetch_running(),
                         $sformatf("%s: program not running", what));
    // The flipped flop holds, so the RTL's own hold and timeline assertions
    // fail at the next edge: off for exactly that edge.
    // A checker whose bank flips in a retiring cycle executes the other
    // bank's word in that same cycle: write address and data may join the
    // PC cause there.
    checker_retires = kind == ec_top_pkg::RECOVER_CHECKER_BANK && env.model.rq.size() > 0 &&
        env.model.rq[0].cycle == t_upset;
    $assertoff(0, dut);
    flip_for_recovery(kind, took);
    env.sb.expect_true(took, $sformatf("%s: the upset did not take", what));
    if (when == ec_top_pkg::WHEN_LOAD)
      env.stim.prog_req = '{valid: 1'b1, bank: 1'b1, addr: 6'(FIRST_FILLER_PC), data: FILLER};
    // The upset's cycle: a switch-copy difference raises fault_o at once
    // (live compare); a bank difference latches at the closing edge.
    env.tick();
    env.sb.expect_true(
        env.last_obs.fault === copy_kind, $sformatf(
        "%s: fault_o %b in the upset's cycle, hand value %b", what, env.last_obs.fault, copy_kind));
    @(posedge tif.clk);
    #1;
    $asserton(0, dut);
    env.tick();
    first_cause = env.last_obs.cause;
    cause_ok = env.last_obs.fault === 1'b1 && (first_cause === expected ||
        (checker_retires && (first_cause | 4'b0011) === (expected | 4'b0011)));
    env.sb.expect_true(cause_ok, $sformatf(
                       "%s: fault_o %b cause %b in the next cycle, hand value 1, %b%s",
                       what,
                       env.last_obs.fault,
                       first_cause,
                       expected,
                       checker_retires ? " (wa, wd may join: the checker retires in that cycle)" : ""
                       ));
    if (when == ec_top_pkg::WHEN_LOAD) begin
      // Cycle 6 of the switch whose load carried the mismatch.
      env.sb.expect_true(env.last_obs.cfg_ack === 1'b1 && env.last_obs.prog_err === !copy_kind,
                         $sformatf(
                         "%s: cycle 6: cfg_ack_o %b prog_err_o %b, hand value 1, %b",
                         what,
                         env.last_obs.cfg_ack,
                         env.last_obs.prog_err,
                         !copy_kind
                         ));
      env.stim.cfg_req.valid = 1'b0;
    end
    if (when != ec_top_pkg::WHEN_DRAIN) begin
      env.tick();
      env.sb.expect_true(env.last_obs.out_vec === ec_top_pkg::TB_SAFE_OUT, $sformatf(
                         "%s: out_o not SAFE_OUT two cycles after the upset", what));
      env.run_cycles(10);
      env.sb.expect_true(
          env.last_obs.fault === 1'b1 && env.last_obs.cause === first_cause &&
                         env.last_obs.retire.valid === 1'b0 &&
                         env.last_obs.out_vec === ec_top_pkg::TB_SAFE_OUT,
          $sformatf("%s: fault not held with fetch stopped and outputs safe", what));
      raise_request(1'b1, 0, 1'b1, c0);
    end
    // Cycle 6 of the clearing switch: acknowledged, and the fault is gone.
    while (env.cyc < c0 + longint'(ec_top_pkg::ACK_LATENCY)) env.tick();
    env.tick();
    env.sb.expect_true(
        env.last_obs.cfg_ack === 1'b1 && env.last_obs.fault === 1'b0 &&
                       env.last_obs.cause === 4'b0000,
        $sformatf(
        "%s: cycle 6 of one clearing switch: cfg_ack_o %b fault_o %b cause %b, hand value 1, 0, 0000",
        what,
        env.last_obs.cfg_ack,
        env.last_obs.fault,
        env.last_obs.cause
        ));
    env.sb.fault_allowed = 1'b0;
    deliberate_upset_window = 1'b0;
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(40);
    expect_first_retire(c0, 0, $sformatf("%s: new program", what));
    env.sb.expect_retired(1, out_a(out_k), out_value, c0, $sformatf("%s: new program", what));
    expect_pin(out_k, out_value, $sformatf("%s: new program's output", what));
    env.sb.expect_true(
        tif.fault === 1'b0 && tif.fault_cause === 4'b0000 && dut.u_pipe.bank_q === 1'b1 &&
                       dut.u_shadow.bank_q === 1'b1 && dut.u_switch_a.status_q.started === 1'b1 &&
                       dut.u_switch_b.status_q.started === 1'b1,
        $sformatf("%s: not running bank 1 in both machines and both copies after the load", what));
    if (cause_ok) env.cov.sample_fault(copy_kind ? ec_top_pkg::CAUSE_SWITCH : ec_top_pkg::CAUSE_PC);
    env.cov.sample_recovery(kind, when);
  endtask

  task automatic test_fault_causes();
    instr_t p0[ec_top_pkg::PROG_WORDS];
    fill(p0);
    // Straight-line code: every result nonzero, so no branch is ever taken;
    // from FIRST_FILLER_PC on every word is the filler.
    p0[0] = op(0, F_LDI, 1, 0, 12'h011);
    p0[1] = op(0, F_ADD, out_a(0), 1, 1);
    p0[2] = op(0, F_ADD, 2, 1, 2);
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p0);
    for (int cause = ec_top_pkg::CAUSE_WA; cause <= ec_top_pkg::CAUSE_SWITCH; cause++) begin
      env.switch_to(1'b0, 0, 1'b1);
      env.run_cycles(20);
      while (dut.u_shadow.pc_q < ec_pkg::pc_t'(FIRST_FILLER_PC)) env.tick();
      expect_pin(0, 16'h0012, "fault_causes OUT0 before the upset");
      upset_for_cause(cause);
    end
    // Either machine's bank select in each drain cycle of a clearing
    // switch, with the same program in both banks: only the bank compare
    // sees it; the clearing switch still clears the fault.
    for (int drain_cycle = 1; drain_cycle <= ec_top_pkg::DRAIN_CYCLES; drain_cycle++) begin
      for (
          int kind = ec_top_pkg::RECOVER_PIPE_BANK; kind <= ec_top_pkg::RECOVER_CHECKER_BANK; kind++
      ) begin
        env.switch_to(1'b0, 0, 1'b1);
        env.run_cycles(20);
        recover_with_one_clear(kind, ec_top_pkg::WHEN_DRAIN, drain_cycle, 0, 16'h0012);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Recovery by one clearing switch: each of the four upsets at random
  // cycles of a running program (different programs in the two banks, so a
  // flipped bank also runs or checks the other bank's words), then the
  // started flags in each drain cycle of the clearing switch, then each of
  // the four in the load cycle of a switch with no fault latched, then each
  // of the four in the recovery load of a clearing switch
  // --------------------------------------------------------------------------
  localparam int RECOVERY_ROUNDS = 4;
  localparam int RECOVERY_MAX_DELAY = 40;

  task automatic test_upset_recovery();
    instr_t p0[ec_top_pkg::PROG_WORDS];
    instr_t p1[ec_top_pkg::PROG_WORDS];
    fill(p0);
    fill(p1);
    p0[0] = op(0, F_LDI, 1, 0, 12'h021);
    p0[1] = op(0, F_ADD, out_a(0), 1, 1);
    p0[2] = op(0, F_ADD, 2, 2, 1);
    p0[3] = op(0, F_ADD, out_a(1), 2, 0);
    p0[4] = op(2, F_LDI, 3, 0, 0);  // zero: back to 2
    p1[0] = op(0, F_LDI, 4, 0, 12'h044);
    p1[1] = op(0, F_ADD, out_a(2), 4, 4);
    p1[2] = op(0, F_ADD, 5, 5, 3);
    p1[3] = op(0, F_ADD, out_a(3), 5, 0);
    p1[4] = op(2, F_LDI, 6, 0, 0);  // zero: back to 2
    env.load_bank(1'b0, p0);
    env.load_bank(1'b1, p1);
    for (int round = 0; round < RECOVERY_ROUNDS; round++) begin
      for (
          int kind = ec_top_pkg::RECOVER_PIPE_BANK; kind <= ec_top_pkg::RECOVER_STARTED_B; kind++
      ) begin
        env.switch_to(1'b0, 0, 1'b1);
        env.run_cycles(env.rng.range(1, RECOVERY_MAX_DELAY));
        recover_with_one_clear(kind, ec_top_pkg::WHEN_RUNNING, 0, 2, 16'h0048);
      end
    end
    for (int drain_cycle = 1; drain_cycle <= ec_top_pkg::DRAIN_CYCLES; drain_cycle++) begin
      for (
          int kind = ec_top_pkg::RECOVER_STARTED_A; kind <= ec_top_pkg::RECOVER_STARTED_B; kind++
      ) begin
        env.switch_to(1'b0, 0, 1'b1);
        env.run_cycles(env.rng.range(1, RECOVERY_MAX_DELAY));
        recover_with_one_clear(kind, ec_top_pkg::WHEN_DRAIN, drain_cycle, 2, 16'h0048);
      end
    end
    for (
        int kind = ec_top_pkg::RECOVER_PIPE_BANK; kind <= ec_top_pkg::RECOVER_STARTED_B; kind++
    ) begin
      env.switch_to(1'b0, 0, 1'b1);
      env.run_cycles(env.rng.range(1, RECOVERY_MAX_DELAY));
      recover_with_one_clear(kind, ec_top_pkg::WHEN_LOAD, 0, 2, 16'h0048);
    end
    // A second flip in the recovery load of the clearing switch that ends
    // the first one's fault: a bank after a started flip, a started flag
    // after a bank flip.
    for (int kind = 0; kind < ec_top_pkg::RECOVER_KINDS; kind++) begin
      env.switch_to(1'b0, 0, 1'b1);
      env.run_cycles(env.rng.range(1, RECOVERY_MAX_DELAY));
      flip_in_recovery_load(
          kind <= ec_top_pkg::RECOVER_CHECKER_BANK ?
                                ec_top_pkg::RECOVER_STARTED_A : ec_top_pkg::RECOVER_PIPE_BANK,
          kind);
    end
  endtask

  // first_kind flips while running and latches the fault; second_kind flips
  // in the load cycle of the clearing switch (bank 0, entry 0) that ends
  // it: a recovery load, where neither the bank compare nor the copies'
  // started flags count, so no new fault: fault_o and fault_cause_o are 0
  // in cycle 6 and bank 0's program runs. A write to the idle bank 1 in
  // that cycle is dropped with prog_err_o when either upset is a bank (the
  // guard sees the flipped bank, 0 to 1, still in place) and accepted when
  // both are started flags.
  task automatic flip_in_recovery_load(int first_kind, int second_kind);
    longint c0;
    bit took;
    bit bank_flipped;
    string what;
    bank_flipped = first_kind <= ec_top_pkg::RECOVER_CHECKER_BANK ||
        second_kind <= ec_top_pkg::RECOVER_CHECKER_BANK;
    what = $sformatf(
        "%s upset in the recovery load after a %s upset",
        recovery_name(
            second_kind
        ),
        recovery_name(
            first_kind
        )
    );
    deliberate_upset_window = 1'b1;
    env.sb.fault_allowed = 1'b1;
    @(posedge tif.clk);
    #1;
    env.sb.expect_true(env.model.sw_state == ec_top_pkg::ST_IDLE && env.model.fetch_running(),
                       $sformatf("%s: program not running", what));
    $assertoff(0, dut);
    flip_for_recovery(first_kind, took);
    env.sb.expect_true(took, $sformatf("%s: the first upset did not take", what));
    env.tick();
    @(posedge tif.clk);
    #1;
    $asserton(0, dut);
    env.tick();
    env.sb.expect_true(
        env.last_obs.fault === 1'b1, $sformatf(
        "%s: fault_o %b after the first upset, hand value 1", what, env.last_obs.fault));
    env.run_cycles(8);
    raise_request(1'b0, 0, 1'b1, c0);
    repeat (ec_top_pkg::DRAIN_CYCLES) env.tick();
    @(posedge tif.clk);
    #1;
    env.sb.expect_true(env.model.sw_state == ec_top_pkg::ST_LOAD && env.model.fault, $sformatf(
                       "%s: not in a load cycle with the fault latched", what));
    $assertoff(0, dut);
    flip_for_recovery(second_kind, took);
    env.sb.expect_true(took, $sformatf("%s: the second upset did not take", what));
    env.stim.prog_req = '{valid: 1'b1, bank: 1'b1, addr: 6'(FIRST_FILLER_PC), data: FILLER};
    env.tick();
    env.sb.expect_true(env.last_obs.fault === 1'b1, $sformatf(
                       "%s: fault_o %b in the load cycle, hand value 1", what, env.last_obs.fault));
    @(posedge tif.clk);
    #1;
    $asserton(0, dut);
    env.tick();
    env.sb.expect_true(
        env.last_obs.cfg_ack === 1'b1 && env.last_obs.fault === 1'b0 &&
                       env.last_obs.cause === 4'b0000 && env.last_obs.prog_err === bank_flipped,
        $sformatf(
        "%s: cycle 6: cfg_ack_o %b fault_o %b cause %b prog_err_o %b, hand value 1, 0, 0000, %b",
        what,
        env.last_obs.cfg_ack,
        env.last_obs.fault,
        env.last_obs.cause,
        env.last_obs.prog_err,
        bank_flipped
        ));
    env.sb.fault_allowed = 1'b0;
    deliberate_upset_window = 1'b0;
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(40);
    expect_first_retire(c0, 0, $sformatf("%s: program after the recovery", what));
    env.sb.expect_retired(1, out_a(0), 16'h0022, c0, $sformatf(
                          "%s: program after the recovery", what));
    expect_pin(0, 16'h0022, $sformatf("%s: output after the recovery", what));
    env.sb.expect_true(
        tif.fault === 1'b0 && dut.u_pipe.bank_q === 1'b0 && dut.u_shadow.bank_q === 1'b0 &&
                       dut.u_switch_a.status_q.started === 1'b1 &&
                       dut.u_switch_b.status_q.started === 1'b1,
        $sformatf("%s: not running bank 0 in both machines and both copies after the load", what));
    env.cov.sample_recovery(second_kind, ec_top_pkg::WHEN_RECOVERY_LOAD);
  endtask

  // --------------------------------------------------------------------------
  // A reset pulse shorter than a cycle between two edges, with assertions
  // on: rst_ni falls GLITCH_FALL into one clock phase and rises GLITCH_WIDTH
  // later, before that phase ends, so no edge sees it low. Every output is
  // at its reset value at once; the edge that closes the pulse's cycle and
  // the next are the two release edges, whose program writes are dropped
  // without prog_err_o; the third edge takes a write and a switch, and the
  // words written before the pulse are all still in the store. Pulses in
  // the low and in the high phase, each from a running program, from an
  // acknowledged switch with valid held high, and from a latched fault.
  // --------------------------------------------------------------------------
  // The clock is 5 time units high and 5 low (ec_tb_clock) and the bench
  // has no timescale: the pulse falls 1 unit into a phase, 2 units wide.
  localparam int GLITCH_FALL = 1;
  localparam int GLITCH_WIDTH = 2;
  localparam int GLITCH_RUNNING = 0;
  localparam int GLITCH_ACK_HIGH = 1;
  localparam int GLITCH_FAULTED = 2;
  localparam int GLITCH_KINDS = 3;
  // Bank 0 word written in the cycle before the pulse (the running bank:
  // dropped with prog_err_o); first bank 0 word written in the pulse's own
  // cycle, one a round; bank 1 words written at the second release edge
  // and at the third edge.
  localparam int GLITCH_GUARDED_ADDR = 40;
  localparam int GLITCH_FALL_ADDR = 41;
  localparam int GLITCH_RELEASE_ADDR = 2;
  localparam int GLITCH_LANDING_ADDR = 3;

  function automatic string glitch_kind_name(int kind);
    case (kind)
      GLITCH_RUNNING: return "running";
      GLITCH_ACK_HIGH: return "cfg_ack_o high";
      default: return "fault latched";
    endcase
  endfunction

  // Every output at its reset value (Interfaces, Reset).
  function automatic bit pins_at_reset();
    return tif.out_vec === ec_top_pkg::TB_SAFE_OUT && tif.fault === 1'b0 &&
        tif.fault_cause === 4'b0000 && tif.cfg_ack === 1'b0 && tif.prog_err === 1'b0;
  endfunction

  function automatic string pins_text();
    return $sformatf(
        "out_o %h fault_o %b fault_cause_o %b cfg_ack_o %b prog_err_o %b",
        tif.out_vec,
        tif.fault,
        tif.fault_cause,
        tif.cfg_ack,
        tif.prog_err
    );
  endfunction

  // The pulse, GLITCH_FALL after the falling edge just passed or, in the
  // high phase, after the next rising edge; the pins are checked just
  // before the fall, in the time step of the fall, just before the rise and
  // after it, with no clock edge in between.
  task automatic reset_glitch_pulse(bit high_phase, int kind, string what);
    longint t_fall;
    int unsigned edges_before;
    if (high_phase) @(posedge tif.clk);
    #(GLITCH_FALL);
    edges_before = u_clock.cycle_count;
    env.sb.expect_true(tif.clk === high_phase, $sformatf(
                       "%s: clk_i %b at the fall, not in the pulse's phase", what, tif.clk));
    // The write to the running bank in the cycle before: its error pulse.
    env.sb.expect_true(tif.prog_err === 1'b1, $sformatf(
                       "%s: prog_err_o %b just before the pulse, hand value 1", what, tif.prog_err
                       ));
    if (kind == GLITCH_FAULTED)
      env.sb.expect_true(tif.fault === 1'b1 && tif.fault_cause !== 4'b0000, $sformatf(
                         "%s: fault not latched just before the pulse: %s", what, pins_text()));
    else
      env.sb.expect_true(
          tif.out_vec !== ec_top_pkg::TB_SAFE_OUT && tif.fault === 1'b0, $sformatf(
          "%s: out_o at SAFE_OUT or fault_o high just before the pulse: %s", what, pins_text()));
    env.sb.expect_true(tif.cfg_ack === 1'(kind == GLITCH_ACK_HIGH), $sformatf(
                       "%s: cfg_ack_o %b just before the pulse", what, tif.cfg_ack));
    env.drv.set_reset(1'b1);
    t_fall = longint'($time);
    fork
      wait (tif.out_vec === ec_top_pkg::TB_SAFE_OUT && tif.fault === 1'b0 &&
            tif.fault_cause === 4'b0000 && tif.cfg_ack === 1'b0 && tif.prog_err === 1'b0);
      #1;
    join_any
    disable fork;
    env.sb.expect_true(longint'($time) == t_fall && pins_at_reset(), $sformatf(
                       "%s: not at reset values in the time step rst_ni fell: %s", what, pins_text()
                       ));
    // The fork ends in the fall's time step, or 1 later if the reset was late.
    if (longint'($time) == t_fall) #(GLITCH_WIDTH);
    else #(GLITCH_WIDTH - 1);
    env.sb.expect_true(
        pins_at_reset() && tif.clk === high_phase && u_clock.cycle_count == edges_before, $sformatf(
        "%s: just before rst_ni rises (edges %0d): %s",
        what,
        u_clock.cycle_count - edges_before,
        pins_text()
        ));
    env.drv.set_reset(1'b0);
    #1;
    env.sb.expect_true(
        pins_at_reset() && tif.clk === high_phase && u_clock.cycle_count == edges_before, $sformatf(
        "%s: after rst_ni rose, before the next edge: %s", what, pins_text()));
  endtask

  task automatic glitch_round(bit high_phase, int kind, int round, instr_t garbage);
    longint c0;
    longint t0;
    int unsigned err_before;
    int fall_addr;
    instr_t landing;
    bit took;
    string what;
    what =
        $sformatf("reset_glitch %s phase, %s", high_phase ? "high" : "low", glitch_kind_name(kind));
    fall_addr = GLITCH_FALL_ADDR + round;
    landing = op(0, F_ADD, out_a(4), 2, 12'(12'h010 + round));
    // Bank 0 running, OUT0 and OUT1 retired away from SAFE_OUT.
    if (kind == GLITCH_ACK_HIGH) begin
      raise_request(1'b0, 0, 1'b1, c0);
      while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
      env.run_cycles(30);
      env.sb.expect_true(env.model.sw_state == ec_top_pkg::ST_ACK && tif.cfg_ack === 1'b1,
                         $sformatf("%s: cfg_ack_o not held by valid", what));
    end else begin
      env.switch_to(1'b0, 0, 1'b1);
      env.run_cycles(30);
    end
    expect_pin(0, 16'h0052, $sformatf("%s: OUT0 before the pulse", what));
    expect_pin(1, 16'h0053, $sformatf("%s: OUT1 before the pulse", what));
    if (kind == GLITCH_FAULTED) begin
      // The pipeline's bank select flips (the model follows it): a PC
      // cause, fault_o latched, outputs at SAFE_OUT, fetch stopped.
      deliberate_upset_window = 1'b1;
      env.sb.fault_allowed = 1'b1;
      @(posedge tif.clk);
      #1;
      env.sb.expect_true(env.model.sw_state == ec_top_pkg::ST_IDLE && env.model.fetch_running(),
                         $sformatf("%s: program not running", what));
      $assertoff(0, dut);
      flip_for_recovery(ec_top_pkg::RECOVER_PIPE_BANK, took);
      env.sb.expect_true(took, $sformatf("%s: the upset did not take", what));
      env.tick();
      @(posedge tif.clk);
      #1;
      $asserton(0, dut);
      env.run_cycles(8);
      env.sb.expect_true(
          env.last_obs.fault === 1'b1 && env.last_obs.out_vec === ec_top_pkg::TB_SAFE_OUT,
          $sformatf(
          "%s: fault_o %b out_o %h after the upset, hand value 1, SAFE_OUT",
          what,
          env.last_obs.fault,
          env.last_obs.out_vec
          ));
    end
    env.sb.expect_true(!env.model.pending(), $sformatf("%s: a switch is pending", what));
    err_before = env.sb.prog_err_pulses;
    // The cycle before the pulse: a write to the running bank, dropped with
    // prog_err_o in the pulse's cycle.
    env.stim.prog_req = '{
        valid: 1'b1,
        bank: 1'b0,
        addr: 6'(GLITCH_GUARDED_ADDR),
        data: garbage
    };
    env.tick();
    env.writes_in_reset = 1'b1;
    if (high_phase) begin
      reset_glitch_pulse(1'b1, kind, what);
      // The env reads rst_ni at falling edges only, and this one comes
      // after the pulse: the model takes the reset here, so that the
      // falling edge compares this cycle's pins with their reset values.
      env.model.reset_state();
      env.sb.reset_seen();
      env.sb.resets_in_operation++;
    end
    // The pulse's cycle, whose closing edge is the first release edge. No
    // falling edge sees rst_ni low, so the model is held in reset here and
    // in the next cycle explicitly (the env reads rst_low_prev as a release
    // cycle to come). rst_ni falls in this cycle, so its write may leave
    // its word old, new or mixed: only prog_err_o is checked for it, and
    // its word leaves the store checks (the model forgets it too).
    env.rst_low_prev  = 1'b1;
    env.stim.prog_req = '{valid: 1'b1, bank: 1'b0, addr: 6'(fall_addr), data: garbage};
    env.tick();
    env.model.known[0][fall_addr] = 1'b0;
    store_excluded[0][fall_addr]  = 1'b1;
    if (!high_phase) begin
      reset_glitch_pulse(1'b0, kind, what);
      env.sb.resets_in_operation++;
    end
    if (kind == GLITCH_FAULTED) begin
      env.sb.fault_allowed = 1'b0;
      deliberate_upset_window = 1'b0;
    end
    // Second release edge: a write to bank 1, which would land outside reset.
    env.rst_low_prev  = 1'b1;
    env.stim.prog_req = '{valid: 1'b1, bank: 1'b1, addr: 6'(GLITCH_RELEASE_ADDR), data: garbage};
    env.tick();
    env.sb.expect_true(
        env.last_obs.out_vec === ec_top_pkg::TB_SAFE_OUT && env.last_obs.fault === 1'b0 &&
                       env.last_obs.cause === 4'b0000 && env.last_obs.cfg_ack === 1'b0 &&
                       env.last_obs.prog_err === 1'b0,
        $sformatf("%s: pins of the cycle after the pulse's: not at reset values", what));
    // Third edge, the first to sample: a write to bank 1 lands and a switch
    // to bank 0, entry 1, without clear is taken (its cycle 0).
    env.stim.prog_req = '{
        valid: 1'b1,
        bank: 1'b1,
        addr: 6'(GLITCH_LANDING_ADDR),
        data: landing
    };
    raise_request(1'b0, 1, 1'b0, c0);
    env.writes_in_reset = 1'b0;
    env.sb.expect_true(
        env.last_obs.out_vec === ec_top_pkg::TB_SAFE_OUT && env.last_obs.fault === 1'b0 &&
                       env.last_obs.cfg_ack === 1'b0 && env.last_obs.prog_err === 1'b0,
        $sformatf("%s: pins of the third edge's cycle: not at reset values", what));
    while (env.model.sw_state != ec_top_pkg::ST_ACK) env.tick();
    env.stim.cfg_req.valid = 1'b0;
    env.run_cycles(20);
    // The dropped write before the pulse pulses prog_err_o once; in the
    // high phase the pulse cuts that pulse before a falling edge sees it.
    env.sb.expect_true(env.sb.prog_err_pulses == err_before + (high_phase ? 0 : 1), $sformatf(
                       "%s: prog_err_o pulses %0d, hand value %0d",
                       what,
                       env.sb.prog_err_pulses - err_before,
                       high_phase ? 0 : 1
                       ));
    store_expect[1][GLITCH_LANDING_ADDR] = landing;
    check_hand_store(what);
    // Registers reset by the pulse: R1 = 0, so OUT0 = 1 and OUT1 = 2.
    expect_first_retire(c0, 1, $sformatf("%s: switch requested at the third edge", what));
    env.sb.expect_retired(1, out_a(0), 16'h0001, c0, $sformatf("%s: bank 0 pc 1", what));
    env.sb.expect_retired(2, out_a(1), 16'h0002, c0, $sformatf("%s: bank 0 pc 2", what));
    expect_pin(0, 16'h0001, $sformatf("%s: OUT0 after the pulse", what));
    expect_pin(1, 16'h0002, $sformatf("%s: OUT1 after the pulse", what));
    // Bank 1: the word aimed at the second release edge is unchanged, the
    // word written at the third edge runs.
    t0 = env.cyc;
    env.switch_to(1'b1, 0, 1'b1);
    env.run_cycles(30);
    env.sb.expect_retired(1, out_a(2), 16'h0062, t0, $sformatf("%s: bank 1 pc 1", what));
    env.sb.expect_retired(2, out_a(3), 16'h0063, t0, $sformatf(
                          "%s: bank 1 word written at the second release edge", what));
    env.sb.expect_retired(3, out_a(4), 16'h0071 + 16'(round), t0, $sformatf(
                          "%s: bank 1 word written at the third edge", what));
    expect_pin(7, safe(7), $sformatf("%s: a word written in reset ran", what));
  endtask

  task automatic test_reset_glitch();
    int round;
    // Bank 0: OUT0 and OUT1 = 0x052 and 0x053, loops at 3. Bank 1: OUT2 to
    // OUT4 = 0x062 to 0x064, loops at 4; word 2 is aimed at by each second
    // release edge, word 3 replaced at each third edge.
    load_reset_programs(12'h051, 2, 12'h061, 3);
    round = 0;
    for (int phase = 0; phase < 2; phase++) begin
      for (int kind = 0; kind < GLITCH_KINDS; kind++) begin
        glitch_round(1'(phase), kind, round, garbage_word());
        round++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // A program write accepted in the cycle before rst_ni falls is in the store
  // after the reset: it waits in the write register at the fall and lands at
  // the first edge in reset. One write in that cycle, and three back to back,
  // the last in that cycle. And a write in the cycle rst_ni falls, which the
  // specification lets be taken in part, so that one word, at an address
  // mixed from that write's and the previous write's, is left undefined:
  // two writes back to back to program words, one to a spare word in the
  // cycle before the fall and one to the next spare word in its cycle; the
  // two spare words differ in the address's lowest bit, so the undefined
  // word is one of them, at most one of them may differ from its hand value
  // (the first spare written, the second not), and neither is run or
  // checked again. Each from a running program (the writes go to the idle
  // bank 1) and from the engine halted by a reset (to bank 0, which ran
  // before that reset), with rst_ni falling in the clock's low phase, as
  // reset_pulse drops it, and in its high phase, just after the edge that
  // takes the last write. After the reset the written bank is switched to
  // and run: every retirement against the model, each OUT word's value by
  // hand at the retire slot and at the pins, every other word of both banks
  // by hand in the store, no prog_err_o.
  // --------------------------------------------------------------------------
  // Program words written before the fall (ending at PRIOR_LAST_ADDR), and
  // whether the two spare words follow, for each of the three patterns.
  localparam int PRIOR_PATTERNS = 3;
  localparam int PRIOR_WRITES[PRIOR_PATTERNS] = '{1, 3, 2};
  localparam bit PRIOR_FALL_WRITE[PRIOR_PATTERNS] = '{1'b0, 1'b0, 1'b1};
  // Words 1 to PRIOR_OUTS of each bank write OUT ports; the spare words of
  // round r are PRIOR_SPARE_ADDR + 2r and the next, above every word run.
  localparam int PRIOR_OUTS = 4;
  localparam int PRIOR_LAST_ADDR = 3;
  localparam int PRIOR_SPARE_ADDR = 32;
  localparam ec_pkg::imm_t PRIOR_BASE0 = 12'h081;
  localparam ec_pkg::imm_t PRIOR_BASE1 = 12'h091;

  // Immediate of each OUT word of each bank, as last written.
  ec_pkg::imm_t prior_imm[ec_pkg::NBANKS][PRIOR_OUTS+1];

  // OUT word k of a bank's program with immediate imm.
  function automatic instr_t prior_word(bit bank, int k, ec_pkg::imm_t imm);
    return op(0, F_ADD, out_a(reset_prog_out(bank) + k - 1), reset_prog_reg(bank), imm);
  endfunction

  // Hand value of a bank's register: its word 0 loads the base.
  function automatic data_t prior_base(bit bank);
    return bank ? data_t'(PRIOR_BASE1) : data_t'(PRIOR_BASE0);
  endfunction

  // Hand value of OUT word k: the bank's base plus its immediate (every
  // immediate here is below 0x800, so its sign extension adds zeros).
  function automatic data_t prior_value(bit bank, int k);
    return prior_base(bank) + data_t'(prior_imm[bank][k]);
  endfunction

  // The OUT ports of a bank's program against their hand values.
  task automatic expect_prior_pins(bit bank, string what);
    for (int k = 1; k <= PRIOR_OUTS; k++)
      expect_pin(reset_prog_out(bank) + k - 1, prior_value(bank, k), $sformatf(
                 "%s: bank %0d word %0d at the pin", what, bank, k));
  endtask

  // Whether a word of the store is one a write partly taken over an earlier
  // one may reach: each bank and address bit from either write.
  function automatic bit prior_mixed(bit bank, int addr, bit write_bank, int first_addr,
                                     int second_addr);
    return bank == write_bank &&
        ((addr ^ first_addr) & ~(first_addr ^ second_addr) & (ec_top_pkg::PROG_WORDS - 1)) == 0;
  endfunction

  // The words a write partly taken in the fall's cycle may reach: at most
  // one differs from its hand value; then they leave the checks for good.
  task automatic check_mixed_words(bit bank, int spare, string what);
    instr_t word;
    int unsigned differ;
    differ = 0;
    for (int a = 0; a < ec_top_pkg::PROG_WORDS; a++) begin
      if (!prior_mixed(bank, a, bank, spare, spare + 1)) continue;
      word = bank ? dut.u_store.gen_bank[1].u_bank.mem_q[a] :
          dut.u_store.gen_bank[0].u_bank.mem_q[a];
      if (word !== store_expect[bank][a]) differ++;
      store_excluded[bank][a]  = 1'b1;
      env.model.known[bank][a] = 1'b0;
    end
    env.sb.expect_true(differ <= 1, $sformatf(
                       "%s: %0d words reached by the write in the fall's cycle differ", what, differ
                       ));
  endtask

  task automatic prior_round(int pattern, bit halted, bit high_phase, int round);
    bit bank;
    bit started;
    int writes;
    int addr;
    int spare;
    longint t0;
    int unsigned err_before;
    string what;
    bank = !halted;
    writes = PRIOR_WRITES[pattern];
    spare = PRIOR_SPARE_ADDR + 2 * round;
    what = $sformatf(
        "reset_after_write (%0d program words%s, %s, %s phase)",
        writes,
        PRIOR_FALL_WRITE[pattern] ? " then 2 spare words, the second in the fall's cycle" : "",
        halted ? "halted" : "running",
        high_phase ? "high" : "low"
    );
    // Bank 0 running.
    env.switch_to(1'b0, 0, 1'b1);
    env.run_cycles(30);
    expect_prior_pins(1'b0, $sformatf("%s: before the reset", what));
    if (halted) begin
      env.reset_pulse(2);
      env.run_cycles(3);
      env.sb.expect_true(!env.model.started, $sformatf("%s: engine not halted", what));
    end
    err_before = env.sb.prog_err_pulses;
    // Back-to-back writes, the last one in the cycle before rst_ni falls.
    for (int i = 0; i < writes; i++) begin
      addr = PRIOR_LAST_ADDR - writes + 1 + i;
      prior_imm[bank][addr] = ec_pkg::imm_t'(256 + 16 * round + addr);
      store_expect[bank][addr] = prior_word(bank, addr, prior_imm[bank][addr]);
      env.write_word(bank, addr, store_expect[bank][addr]);
    end
    if (PRIOR_FALL_WRITE[pattern]) begin
      store_expect[bank][spare] = garbage_word();
      env.write_word(bank, spare, store_expect[bank][spare]);
    end
    started = env.model.started;
    if (high_phase) begin
      // Just after the edge that takes the last write. The env reads rst_ni
      // at falling edges only: the model takes the reset here, so that the
      // next falling edge compares the pins with their reset values.
      @(posedge tif.clk);
      #(GLITCH_FALL);
      env.drv.set_reset(1'b1);
      env.model.reset_state();
      env.sb.reset_seen();
      if (started) env.sb.resets_in_operation++;
    end else begin
      env.req_assert_reset = 1'b1;
    end
    // The cycle in which rst_ni falls (in the high phase its inputs change
    // after the fall).
    if (PRIOR_FALL_WRITE[pattern]) begin
      env.writes_in_reset = 1'b1;
      env.stim.prog_req   = '{valid: 1'b1, bank: bank, addr: 6'(spare + 1), data: garbage_word()};
    end
    env.hold_and_release(2);
    env.writes_in_reset = 1'b0;
    if (PRIOR_FALL_WRITE[pattern]) check_mixed_words(bank, spare, what);
    // Out of reset, engine halted: run the written bank.
    t0 = env.cyc;
    env.switch_to(bank, 0, 1'b1);
    env.run_cycles(30);
    env.sb.expect_retired(0, reset_prog_reg(bank), prior_base(bank), t0, $sformatf(
                          "%s: bank %0d word 0", what, bank));
    for (int k = 1; k <= PRIOR_OUTS; k++) begin
      env.sb.expect_retired(k, out_a(reset_prog_out(bank) + k - 1), prior_value(bank, k), t0,
                            $sformatf("%s: bank %0d word %0d", what, bank, k));
    end
    expect_prior_pins(bank, what);
    env.sb.expect_true(env.sb.prog_err_pulses == err_before, $sformatf(
                       "%s: prog_err_o pulsed %0d times", what, env.sb.prog_err_pulses - err_before
                       ));
    check_hand_store(what);
  endtask

  task automatic test_reset_after_write();
    int round;
    load_reset_programs(PRIOR_BASE0, PRIOR_OUTS, PRIOR_BASE1, PRIOR_OUTS);
    foreach (prior_imm[b, k]) prior_imm[b][k] = ec_pkg::imm_t'(k);
    round = 0;
    for (int pattern = 0; pattern < PRIOR_PATTERNS; pattern++) begin
      for (int phase = 0; phase < 2; phase++) begin
        for (int halted = 0; halted < 2; halted++) begin
          prior_round(pattern, 1'(halted), 1'(phase), round);
          round++;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Program store contents against the model: every word the model knows
  // (accepted writes only) must be in the bank's flops, so a dropped write
  // that changed a word is caught here as well as by execution.
  // --------------------------------------------------------------------------
  task automatic check_store(string what);
    instr_t word;
    int unsigned compared;
    compared = 0;
    for (int b = 0; b < ec_pkg::NBANKS; b++) begin
      for (int a = 0; a < ec_top_pkg::PROG_WORDS; a++) begin
        if (env.model.known[b][a]) begin
          word = (b == 0) ? dut.u_store.gen_bank[0].u_bank.mem_q[a] :
              dut.u_store.gen_bank[1].u_bank.mem_q[a];
          compared++;
          env.sb.checks++;
          if (word !== env.model.mem[b][a])
            env.sb.error(
                $sformatf(
                "%s: store bank %0d word %0d is %h, model %h", what, b, a, word, env.model.mem[b][a]
                ));
        end
      end
    end
    $display("store contents: %0d known words compared (%s)", compared, what);
  endtask

  task automatic run_directed(string name);
    case (name)
      "branch_self": test_branch_self();
      "squash_out": test_squash_out();
      "switch_on_branch": test_switch_on_branch();
      "same_cycle_rw": test_same_cycle_rw();
      "in_write_read": test_in_write_read();
      "guard": test_guard();
      "cfg_change": test_cfg_change();
      "fault": test_fault();
      "reset": test_reset();
      "reset_write": test_reset_write();
      "reset_late_release": test_reset_late_release();
      "reset_states": test_reset_states();
      "fault_causes": test_fault_causes();
      "upset_recovery": test_upset_recovery();
      "reset_glitch": test_reset_glitch();
      "reset_after_write": test_reset_after_write();
      default: env.sb.error($sformatf("unknown test %s", name));
    endcase
    env.run_cycles(10);
    check_store(name);
  endtask

  // --------------------------------------------------------------------------
  // Run selection: +test=random (default, knobs in ec_knobs), one directed
  // test by name, or +test=all for every directed test with a reset between
  // --------------------------------------------------------------------------
  initial begin
    string test_name;
    string run_name;
    int unsigned seed;
    ec_top_pkg::ec_knobs knobs;
    ec_top_pkg::ec_random_test rnd;
    string directed[$];
    directed = '{
        "branch_self",
        "squash_out",
        "switch_on_branch",
        "same_cycle_rw",
        "in_write_read",
        "guard",
        "cfg_change",
        "fault",
        "reset",
        "reset_write",
        "reset_late_release",
        "reset_states",
        "fault_causes",
        "upset_recovery",
        "reset_after_write"
    };
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    watchdog_max = DIRECTED_WATCHDOG_CYCLES;
    run_name = $sformatf("%s seed %0d", test_name, seed);
    $display("echo_check top bench: test %s seed %0d", test_name, seed);
    tif.rst_ni = 1'b1;
    tif.cfg_req = '0;
    tif.prog_req = '0;
    tif.in_vec = '0;
    env = new(tif, seed, run_name);
    env.sb.verbose = $test$plusargs("verbose");
    // Random runs must measure both targets; directed runs check them too.
    env.sb.targets_required = test_name == "random";
    if (test_name == "random") begin
      knobs = new();
      knobs.read_plusargs();
      watchdog_max = int'(knobs.cycles) + RANDOM_WATCHDOG_MARGIN;
      rnd = new(env, seed, knobs);
      rnd.run();
      check_store("random");
      env.finish();
    end else begin
      env.watchdog_limit = 40000;
      env.power_on();
      if (test_name == "all") begin
        foreach (directed[i]) begin
          $display("directed test %s from cycle %0d", directed[i], env.cyc);
          run_directed(directed[i]);
          env.reset_pulse(2);
        end
      end else begin
        run_directed(test_name);
      end
      env.finish();
    end
  end

endmodule
