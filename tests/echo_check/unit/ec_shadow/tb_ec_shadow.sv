// Unit bench of ec_shadow: correct retirement streams from an independent
// model of the unpipelined machine and of BR's taken flag, single corruptions
// (write address, write data, zero flag, dropped or extra retirement, virtual
// PC, BR taken flag) whose cause bits and cycle a model of the checker's
// compare rules predicts, and load cycles where the PC compare does not count.
module tb_ec_shadow;
  // A distinctive safe value per port, so a wrong index or a missed clear shows.
  localparam ec_pkg::ec_cfg_t TB_CFG = '{
      safe_out: {16'hB807, 16'hA906, 16'h9A05, 16'h8B04, 16'h7C03, 16'h6D02, 16'h5E01, 16'h4F00}
  };
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned DETECT_WINDOW = 12;
  // Correct cycles a BR-flag injection may wait for BR to be taken (or empty).
  localparam int unsigned BR_WAIT_LIMIT = 60;

  typedef struct packed {
    logic        retire_valid;
    logic [4:0]  wa;
    logic [15:0] wd;
    logic        zero;
    logic [15:0] in_operand;
    logic [5:0]  vpc;
    logic        br_taken;
    logic        load;
    logic [5:0]  load_pc;
    logic        load_bank;
    logic        clear;
  } stim_t;

  logic clk;
  logic rst_n;
  logic load;
  ec_pkg::pc_t load_pc;
  logic load_bank;
  logic clear;
  logic imem_bank;
  ec_pkg::pc_t imem_addr;
  ec_pkg::instr_t imem_data;
  ec_pkg::retire_t retire;
  ec_pkg::pc_t vpc;
  logic br_taken;
  ec_pkg::fault_cause_t mismatch;
  logic out_we;
  logic [2:0] out_idx;
  ec_pkg::data_t out_data;

  // The bench is the program store: two banks of 64 words, read combinationally.
  bit [31:0] store_mem[2][64];
  assign imem_data = store_mem[imem_bank][imem_addr];

  ec_shadow #(
      .CFG(TB_CFG)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .load_i     (load),
      .load_pc_i  (load_pc),
      .load_bank_i(load_bank),
      .clear_i    (clear),
      .imem_bank_o(imem_bank),
      .imem_addr_o(imem_addr),
      .imem_data_i(imem_data),
      .retire_i   (retire),
      .vpc_i      (vpc),
      .br_taken_i (br_taken),
      .mismatch_o (mismatch),
      .out_we_o   (out_we),
      .out_idx_o  (out_idx),
      .out_data_o (out_data)
  );

  int unsigned watchdog_limit;

  ec_tb_clock u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(watchdog_limit),
      .clk_o           (clk)
  );

  ec_shadow_tb_pkg::spec_machine ref_machine;  // what the pipeline retires
  ec_shadow_tb_pkg::spec_machine chk_machine;  // what the checker holds
  ec_shadow_tb_pkg::program_gen gen;

  int unsigned cycle_count;  // cycles the bench has stepped through
  int unsigned gap_left;
  bit [15:0] safe_values[8];

  // Cover counts.
  int unsigned cov_func[16];
  int unsigned cov_retire, cov_gap, cov_taken, cov_self_branch, cov_in_read, cov_in_write;
  int unsigned cov_out_read, cov_out_write, cov_checked_out, cov_load, cov_load_clear;
  int unsigned cov_load_retire, cov_reset, cov_bank_refill;
  int unsigned cov_load_pc_diff, cov_load_pc_diff_retire, cov_load_pc_diff_flagged;
  int unsigned cov_load_pc_diff_out_write;
  int unsigned dir_left_behind, dir_vpc_wrong, dir_silent_after, dir_retire_in_load[3];
  int unsigned inj_done[ec_shadow_tb_pkg::NUM_KINDS];
  int unsigned inj_detected[ec_shadow_tb_pkg::NUM_KINDS];
  int unsigned inj_masked[ec_shadow_tb_pkg::NUM_KINDS];
  int unsigned inj_latency_max[ec_shadow_tb_pkg::NUM_KINDS];
  int unsigned inj_cause[ec_shadow_tb_pkg::NUM_KINDS][16];
  int unsigned extra_variant[4];
  // Zero-flag injections: flag raised on a non-zero result, flag dropped on a
  // zero result, and either on a slot whose target is pc + 1, where only the
  // timing of later retirements would show it.
  int unsigned zero_raised, zero_dropped, zero_next_target;
  // BR taken cycles of the correct stream (the stream does not model the four
  // stutters, so some also retire), load cycles whose taken flag differs,
  // resets that clear a set checker flag, dropped retirements of a branch to
  // itself (vpc does not move; only the taken compare sees the drop), and
  // BR-flag injections: spurious or dropped flag, with or without a retirement.
  int unsigned cov_br_taken, cov_br_taken_retire, cov_load_taken_diff, cov_reset_taken;
  int unsigned drop_self_branch;
  int unsigned br_spurious, br_spurious_retire, br_dropped, br_dropped_retire;

  // BR of a correct pipeline: taken in the cycle after the pipeline retired
  // a zero-result instruction. The pipeline is the reference machine, so the
  // flag follows its retirements, not what a corrupted retire slot shows.
  bit pipe_br_taken;
  bit pipe_retired_zero;  // the reference retired a zero result this cycle
  // The checker's own flag as the specification sets it: at the edge closing
  // a retirement cycle in which its own result was zero.
  bit chk_taken;

  // Last retired slot, for stale repeats and fall-through slots.
  bit last_valid;
  bit [4:0] last_wa;
  bit [15:0] last_wd;
  bit last_zero;
  bit last_taken;
  bit [5:0] last_pc;

  // The run ends at the tenth error.
  ec_tb_pkg::ec_tb_report results = new(MAX_ERRORS, 1'b1);

  task automatic report_error(input string msg);
    results.error($sformatf("cycle %0d: %s", cycle_count, msg));
  endtask

  task automatic check_file();
    for (int i = 0; i < ec_shadow_tb_pkg::NUM_RF; i++) begin
      results.check_equal(cycle_count, $sformatf("register file entry %0d", i),
                          32'(dut.u_rf.mem_q[i]), 32'(chk_machine.regs[i]));
    end
  endtask

  function automatic void refill_bank(bit bank);
    for (int a = 0; a < ec_shadow_tb_pkg::NUM_WORDS; a++) store_mem[bank][a] = gen.word(6'(a));
    cov_bank_refill++;
  endfunction

  // Rewrite a bank only while neither machine executes from it.
  function automatic void maybe_refill(bit bank);
    if ((!ref_machine.pc_known || ref_machine.bank != bank) &&
        (!chk_machine.pc_known || chk_machine.bank != bank) && $urandom_range(
            1
        ) == 1)
      refill_bank(bank);
  endfunction

  // Drive one cycle's inputs at the falling edge, compare the checker's
  // outputs with the compare rules of the specification, then let the
  // rising edge update the checker model as the checker must update.
  task automatic apply_cycle(input stim_t stim, output bit [3:0] predicted);
    bit [31:0] word;
    bit [ 4:0] chk_wa;
    bit [15:0] chk_result;
    bit [ 5:0] chk_next_pc;
    bit chk_zero, pc_differs, taken_differs, exp_pc, exp_wa, exp_wd, agree, exp_we;

    retire.valid = stim.retire_valid;
    retire.wa = stim.wa;
    retire.wd = stim.wd;
    retire.zero = stim.zero;
    retire.in_operand = stim.in_operand;
    vpc = stim.vpc;
    br_taken = stim.br_taken;
    load = stim.load;
    load_pc = stim.load_pc;
    load_bank = stim.load_bank;
    clear = stim.clear;
    #1;

    if (stim.retire_valid && !chk_machine.pc_known) begin
      report_error("bench: retirement before the first load");
    end
    word = store_mem[chk_machine.bank][chk_machine.pc];
    chk_machine.execute(word, stim.in_operand, chk_wa, chk_result, chk_next_pc);
    chk_zero = ec_shadow_tb_pkg::spec_zero(chk_result);
    pc_differs = chk_machine.pc_known && (chk_machine.pc != stim.vpc);
    // The checker's taken flag against BR's is part of the PC compare.
    taken_differs = chk_taken != stim.br_taken;
    // Both PCs are overwritten at a load edge with the pipe empty, so the PC
    // compare does not count in a load cycle; write address and data do.
    exp_pc = (pc_differs || taken_differs) && !stim.load;
    exp_wa = stim.retire_valid && (chk_wa != stim.wa);
    // The zero flag the slot carried is compared with the checker's own and
    // counts as a write-data difference.
    exp_wd = stim.retire_valid && ((chk_result != stim.wd) || (chk_zero != stim.zero));
    agree = stim.retire_valid && chk_machine.pc_known && !exp_pc && !exp_wa && !exp_wd;
    exp_we = agree && ec_shadow_tb_pkg::addr_is_out(chk_wa);
    predicted = {1'b0, exp_pc, exp_wd, exp_wa};

    results.check_equal(cycle_count, "mismatch_o.switch_mismatch", 32'(mismatch.switch_mismatch),
                        32'd0);
    results.check_equal(cycle_count, "mismatch_o.wa_mismatch", 32'(mismatch.wa_mismatch),
                        32'(exp_wa));
    results.check_equal(cycle_count, "mismatch_o.wd_mismatch", 32'(mismatch.wd_mismatch),
                        32'(exp_wd));
    // The PC after reset and before the first load is not specified, but a
    // load cycle never counts the PC compare, whatever the PC holds.
    if (chk_machine.pc_known || stim.load) begin
      results.check_equal(cycle_count, "mismatch_o.pc_mismatch", 32'(mismatch.pc_mismatch),
                          32'(exp_pc));
    end
    if (chk_machine.pc_known) begin
      results.check_equal(cycle_count, "imem_addr_o", 32'(imem_addr), 32'(chk_machine.pc));
      results.check_equal(cycle_count, "imem_bank_o", 32'(imem_bank), 32'(chk_machine.bank));
    end
    results.check_equal(cycle_count, "out_we_o", 32'(out_we), 32'(exp_we));
    if (exp_we) begin
      results.check_equal(cycle_count, "out_idx_o", 32'(out_idx), 32'(chk_wa[2:0]));
      results.check_equal(cycle_count, "out_data_o", 32'(out_data), 32'(chk_result));
      cov_checked_out++;
    end
    check_file();
    if (stim.load && pc_differs) begin
      cov_load_pc_diff++;
      if (stim.retire_valid) cov_load_pc_diff_retire++;
      if (exp_wa || exp_wd) cov_load_pc_diff_flagged++;
      if (exp_we) cov_load_pc_diff_out_write++;
    end
    if (stim.load && taken_differs) cov_load_taken_diff++;
    if (pipe_br_taken && stim.br_taken == pipe_br_taken) begin
      cov_br_taken++;
      if (stim.retire_valid) cov_br_taken_retire++;
    end

    @(posedge clk);
    // On every retirement, agreeing or not, the checker writes its own
    // result and steps (a mismatch latches the fault, so only the output
    // write waits for agreement); a load wins for the PC and a clear wins
    // over the write. Its taken flag follows its own zero flag.
    if (stim.retire_valid) chk_machine.commit(chk_wa, chk_result, chk_next_pc);
    if (stim.load) chk_machine.load(stim.load_pc, stim.load_bank, stim.clear);
    chk_taken = stim.retire_valid && chk_zero;
    pipe_br_taken = pipe_retired_zero;
    pipe_retired_zero = 1'b0;
    @(negedge clk);
    cycle_count++;
  endtask

  function automatic stim_t idle_stim();
    stim_t stim;
    stim = '0;
    stim.wa = 5'($urandom);
    stim.wd = 16'($urandom);
    // Any flag: the slot is not valid, so nothing of it may be compared.
    stim.zero = 1'($urandom);
    stim.in_operand = 16'($urandom);
    stim.vpc = ref_machine.pc_known ? ref_machine.pc : 6'($urandom);
    stim.br_taken = pipe_br_taken;
    return stim;
  endfunction

  // The correct slot of the next instruction of the reference machine.
  function automatic void next_slot(output bit [4:0] wa, output bit [15:0] wd,
                                    output bit [15:0] in_operand, output bit [5:0] next_pc);
    bit [31:0] word;
    word = store_mem[ref_machine.bank][ref_machine.pc];
    in_operand = 16'($urandom);
    ref_machine.execute(word, in_operand, wa, wd, next_pc);
  endfunction

  function automatic void retire_reference(bit [4:0] wa, bit [15:0] wd, bit [5:0] next_pc);
    bit [31:0] word;
    word = store_mem[ref_machine.bank][ref_machine.pc];
    cov_retire++;
    cov_func[word[25:22]]++;
    if (wd == 16'd0) cov_taken++;
    if (wd == 16'd0 && word[31:26] == ref_machine.pc) cov_self_branch++;
    if (ec_shadow_tb_pkg::addr_is_in(word[16:12])) cov_in_read++;
    if (ec_shadow_tb_pkg::addr_is_out(word[16:12])) cov_out_read++;
    if (ec_shadow_tb_pkg::addr_is_in(wa)) cov_in_write++;
    if (ec_shadow_tb_pkg::addr_is_out(wa)) cov_out_write++;
    last_valid = 1'b1;
    last_wa = wa;
    last_wd = wd;
    last_zero = ec_shadow_tb_pkg::spec_zero(wd);
    last_taken = (wd == 16'd0);
    last_pc = ref_machine.pc;
    pipe_retired_zero = ec_shadow_tb_pkg::spec_zero(wd);
    ref_machine.commit(wa, wd, next_pc);
  endfunction

  function automatic void pick_gap();
    int unsigned roll;
    roll = $urandom_range(99);
    if (roll < 60) gap_left = 0;
    else if (roll < 75) gap_left = 1;
    else if (roll < 87) gap_left = 4;
    else if (roll < 96) gap_left = $urandom_range(2, 3);
    else gap_left = $urandom_range(5, 12);
  endfunction

  // One cycle of a correct stream: a retirement or a gap, vpc the PC of the
  // next instruction to retire, loads (with or without clear) in gaps.
  task automatic stream_cycle(input bit allow_load, input bit expect_clean,
                              output bit [3:0] predicted);
    stim_t stim;
    bit [4:0] wa;
    bit [15:0] wd, in_operand;
    bit [5:0] next_pc;
    stim = idle_stim();
    if (gap_left == 0) begin
      next_slot(wa, wd, in_operand, next_pc);
      stim.retire_valid = 1'b1;
      stim.wa = wa;
      stim.wd = wd;
      stim.zero = ec_shadow_tb_pkg::spec_zero(wd);
      stim.in_operand = in_operand;
      retire_reference(wa, wd, next_pc);
      pick_gap();
      // A load in a retirement cycle takes the PC; the write still happens.
      if (allow_load && $urandom_range(99) < 2) begin
        stim.load = 1'b1;
        stim.load_pc = 6'($urandom);
        stim.load_bank = ref_machine.bank;
        cov_load_retire++;
      end
    end else begin
      gap_left--;
      cov_gap++;
      if (allow_load && $urandom_range(99) < 4) begin
        stim.load = 1'b1;
        stim.load_pc = 6'($urandom);
        stim.load_bank = 1'($urandom);
        stim.clear = 1'($urandom);
        maybe_refill(stim.load_bank);
      end
    end
    if (stim.load) begin
      cov_load++;
      if (stim.clear) cov_load_clear++;
      ref_machine.load(stim.load_pc, stim.load_bank, stim.clear);
    end
    apply_cycle(stim, predicted);
    if (expect_clean) begin
      if (predicted != 4'd0)
        report_error("bench: checker model predicts a mismatch on a correct stream");
      if (!ref_machine.same_as(chk_machine))
        report_error("bench: reference and checker models differ");
    end
  endtask

  // A gap cycle with a load, and optionally a clear, of a random PC and bank.
  task automatic load_cycle(input bit with_clear);
    stim_t stim;
    bit [3:0] predicted;
    stim = idle_stim();
    stim.load = 1'b1;
    stim.load_pc = 6'($urandom);
    stim.load_bank = 1'($urandom);
    stim.clear = with_clear;
    maybe_refill(stim.load_bank);
    cov_load++;
    if (with_clear) cov_load_clear++;
    ref_machine.load(stim.load_pc, stim.load_bank, stim.clear);
    apply_cycle(stim, predicted);
    gap_left = $urandom_range(0, 2);
  endtask

  // Reset asserted between edges; the register file must go to its reset
  // values at once. Starts and ends at a falling edge.
  task automatic reset_in_operation();
    stim_t stim;
    stim = idle_stim();
    retire.valid = 1'b0;
    retire.wa = stim.wa;
    retire.wd = stim.wd;
    retire.zero = stim.zero;
    retire.in_operand = stim.in_operand;
    load = 1'b0;
    clear = 1'b0;
    #2 rst_n = 1'b0;
    // BR is reset with the pipeline; the checker's own flag resets to 0.
    br_taken = 1'b0;
    #1;
    cov_reset++;
    if (chk_taken) cov_reset_taken++;
    chk_taken = 1'b0;
    pipe_br_taken = 1'b0;
    pipe_retired_zero = 1'b0;
    ref_machine.reset();
    chk_machine.reset();
    check_file();
    results.check_equal(cycle_count, "checker taken flag in reset", 32'(dut.taken_q), 32'd0);
    results.check_equal(cycle_count, "out_we_o in reset", 32'(out_we), 32'd0);
    repeat ($urandom_range(
        1, 3
    )) begin
      @(negedge clk);
      cycle_count++;
      check_file();
    end
    #2 rst_n = 1'b1;
    @(negedge clk);
    cycle_count++;
    check_file();
  endtask

  // The load cycle of the directed cases: a random entry PC and bank, with
  // vpc still showing the PC difference that the case built up and, when
  // taken_wrong is set, a BR taken flag that differs from the checker's too.
  function automatic stim_t directed_load_stim(bit [5:0] stale_vpc, bit with_clear,
                                               bit taken_wrong);
    stim_t stim;
    stim = idle_stim();
    stim.vpc = stale_vpc;
    if (taken_wrong) stim.br_taken = !chk_taken;
    stim.load = 1'b1;
    stim.load_pc = 6'($urandom);
    stim.load_bank = 1'($urandom);
    stim.clear = with_clear;
    return stim;
  endfunction

  // After a load both PCs are the entry PC, and a correct stream is silent.
  task automatic expect_silent_after_load(input bit [5:0] entry_pc, input string what);
    bit [3:0] predicted;
    int unsigned stream_len;
    results.check_equal(cycle_count, $sformatf("%s: imem_addr_o after the load", what),
                        32'(imem_addr), 32'(entry_pc));
    if (!ref_machine.same_as(chk_machine) || ref_machine.pc != entry_pc)
      report_error($sformatf("bench: %s: models apart after the load", what));
    gap_left   = 0;
    stream_len = $urandom_range(6, 20);
    // A correct stream reports any predicted mismatch itself; count the silent cycles.
    repeat (stream_len) begin
      stream_cycle(1'b0, 1'b1, predicted);
      if (predicted == 4'd0) dir_silent_after++;
    end
  endtask

  // A PC difference that persists into a load cycle. Either the checker is
  // left behind by a dropped retirement (the pipeline moved on; a clearing
  // load ends it), or vpc is wrong for a few cycles up to and including the
  // load. The PC compare fires before the load and must not count in it.
  task automatic directed_pc_into_load(input bit left_behind, input bit taken_wrong);
    stim_t stim;
    bit [3:0] predicted;
    bit [4:0] wa;
    bit [15:0] wd, in_operand;
    bit [5:0] next_pc, stale_vpc;
    bit with_clear;
    string what;

    what = left_behind ? "checker left behind into a load" : "wrong vpc into a load";
    with_clear = 1'($urandom);
    if (left_behind) begin
      stim = idle_stim();
      next_slot(wa, wd, in_operand, next_pc);
      stim.wa = wa;
      stim.wd = wd;
      stim.zero = ec_shadow_tb_pkg::spec_zero(wd);
      stim.in_operand = in_operand;
      retire_reference(wa, wd, next_pc);
      apply_cycle(stim, predicted);
      if (predicted != 4'd0)
        report_error($sformatf("bench: %s: causes %b at the drop", what, predicted));
      // The register files now differ by the dropped write: only a clear resynchronizes.
      with_clear = 1'b1;
    end
    // True vpc of the pipeline, or a wrong one; a self-branch leaves no
    // difference behind, so fall back to a wrong vpc.
    stale_vpc = ref_machine.pc;
    if (!left_behind || stale_vpc == chk_machine.pc)
      stale_vpc = chk_machine.pc ^ 6'($urandom_range(1, 63));
    if (left_behind) dir_left_behind++;
    else dir_vpc_wrong++;

    repeat ($urandom_range(
        0, 4
    )) begin
      stim = idle_stim();
      stim.vpc = stale_vpc;
      apply_cycle(stim, predicted);
      if (predicted != 4'b0100)
        report_error($sformatf("bench: %s: causes %b before the load", what, predicted));
    end

    stim = directed_load_stim(stale_vpc, with_clear, taken_wrong);
    if (stim.vpc == chk_machine.pc) report_error($sformatf("bench: %s: no PC difference", what));
    maybe_refill(stim.load_bank);
    cov_load++;
    if (with_clear) cov_load_clear++;
    ref_machine.load(stim.load_pc, stim.load_bank, stim.clear);
    apply_cycle(stim, predicted);
    if (predicted != 4'd0)
      report_error($sformatf("bench: %s: causes %b in the load cycle", what, predicted));
    expect_silent_after_load(stim.load_pc, what);
  endtask

  // A retirement presented in a load cycle with a PC difference. The switch
  // empties the pipe before a load, so this is the unit's contract only:
  // write address and data are still compared there (variants 0 and 1, a
  // corrupted slot: the checker still executes it and writes its own
  // result, so the reference takes the same step), and a slot that agrees
  // is a checked retirement (variant 2).
  task automatic directed_retire_in_load(input int unsigned variant, input bit taken_wrong);
    stim_t stim;
    bit [3:0] predicted, expected;
    bit [4:0] wa;
    bit [15:0] wd, in_operand;
    bit [5:0] next_pc;

    stim =
        directed_load_stim(ref_machine.pc ^ 6'($urandom_range(1, 63)), 1'($urandom), taken_wrong);
    next_slot(wa, wd, in_operand, next_pc);
    stim.retire_valid = 1'b1;
    stim.wa = wa;
    stim.wd = wd;
    stim.zero = ec_shadow_tb_pkg::spec_zero(wd);
    stim.in_operand = in_operand;
    case (variant)
      0: begin
        stim.wa  = wa ^ 5'($urandom_range(1, 31));
        expected = 4'b0001;
      end
      1: begin
        stim.wd  = wd ^ 16'($urandom_range(1, 65535));
        expected = 4'b0010;
      end
      default: begin
        expected = 4'b0000;
      end
    endcase
    retire_reference(wa, wd, next_pc);
    dir_retire_in_load[variant]++;
    maybe_refill(stim.load_bank);
    cov_load++;
    if (stim.clear) cov_load_clear++;
    ref_machine.load(stim.load_pc, stim.load_bank, stim.clear);
    apply_cycle(stim, predicted);
    if (predicted != expected) begin
      report_error($sformatf(
                   "bench: retirement in a load cycle, variant %0d: causes %b, specification gives %b",
                   variant,
                   predicted,
                   expected
                   ));
    end
    expect_silent_after_load(stim.load_pc, "retirement in a load cycle");
  endtask

  // One injected corruption, checked cycle by cycle until the checker must
  // have reacted, then a load with clear to start the next one clean.
  task automatic run_injection(input int unsigned kind);
    stim_t stim;
    bit [3:0] predicted, expected_first;
    bit [4:0] wa;
    bit [15:0] wd, in_operand;
    bit [5:0] next_pc, dropped_pc;
    int unsigned waited, variant;
    bit detected, dropped_zero;

    stim = idle_stim();
    expected_first = 4'd0;
    case (kind)
      ec_shadow_tb_pkg::INJ_WA, ec_shadow_tb_pkg::INJ_WD: begin
        next_slot(wa, wd, in_operand, next_pc);
        stim.retire_valid = 1'b1;
        stim.wa = wa;
        stim.wd = wd;
        stim.zero = ec_shadow_tb_pkg::spec_zero(wd);
        stim.in_operand = in_operand;
        if (kind == ec_shadow_tb_pkg::INJ_WA) begin
          stim.wa = wa ^ 5'($urandom_range(1, 31));
          expected_first = 4'b0001;
        end else begin
          // An upset in the data alone: the flag stays the correct result's.
          stim.wd = wd ^ 16'($urandom_range(1, 65535));
          expected_first = 4'b0010;
        end
        retire_reference(wa, wd, next_pc);
      end
      ec_shadow_tb_pkg::INJ_ZERO: begin
        // A correct slot whose zero flag alone is flipped.
        next_slot(wa, wd, in_operand, next_pc);
        stim.retire_valid = 1'b1;
        stim.wa = wa;
        stim.wd = wd;
        stim.zero = !ec_shadow_tb_pkg::spec_zero(wd);
        stim.in_operand = in_operand;
        if (stim.zero) zero_raised++;
        else zero_dropped++;
        if (store_mem[ref_machine.bank][ref_machine.pc][31:26] == ref_machine.pc + 6'd1)
          zero_next_target++;
        expected_first = 4'b0010;
        retire_reference(wa, wd, next_pc);
      end
      ec_shadow_tb_pkg::INJ_DROP: begin
        // The pipeline retires the slot (the reference advances) but valid is lost.
        next_slot(wa, wd, in_operand, next_pc);
        stim.wa = wa;
        stim.wd = wd;
        stim.zero = ec_shadow_tb_pkg::spec_zero(wd);
        stim.in_operand = in_operand;
        dropped_pc = ref_machine.pc;
        dropped_zero = ec_shadow_tb_pkg::spec_zero(wd);
        if (next_pc == dropped_pc) drop_self_branch++;
        retire_reference(wa, wd, next_pc);
        expected_first = 4'b0000;
      end
      ec_shadow_tb_pkg::INJ_EXTRA: begin
        // A retirement the pipeline did not make, with a plausible slot.
        variant = $urandom_range(3);
        if (variant == 2 && !last_taken) variant = 0;
        if (variant == 1 && !last_valid) variant = 0;
        extra_variant[variant]++;
        stim.retire_valid = 1'b1;
        case (variant)
          0: begin  // the next slot, retired once too early
            next_slot(wa, wd, in_operand, next_pc);
            stim.wa = wa;
            stim.wd = wd;
            stim.zero = ec_shadow_tb_pkg::spec_zero(wd);
            stim.in_operand = in_operand;
          end
          1: begin  // the last retired slot again
            stim.wa   = last_wa;
            stim.wd   = last_wd;
            stim.zero = last_zero;
          end
          2: begin  // the fall-through slot a taken branch should have squashed
            ref_machine.execute(store_mem[ref_machine.bank][last_pc+6'd1], stim.in_operand, wa, wd,
                                next_pc);
            stim.wa   = wa;
            stim.wd   = wd;
            stim.zero = ec_shadow_tb_pkg::spec_zero(wd);
          end
          default: begin
            stim.wa = gen.pick_addr(50, 18);
          end
        endcase
      end
      ec_shadow_tb_pkg::INJ_BR: begin
        // BR's taken flag flipped for one cycle: spurious where BR is empty,
        // dropped where it holds a taken branch. The correct stream runs on
        // until BR is in the state that the variant corrupts.
        variant = $urandom_range(1);
        waited  = 0;
        while (pipe_br_taken != variant[0] && waited < BR_WAIT_LIMIT) begin
          stream_cycle(1'b0, 1'b1, predicted);
          waited++;
        end
        if (pipe_br_taken != variant[0])
          report_error(
              $sformatf(
              "bench: BR not %s within %0d cycles", variant[0] ? "taken" : "empty", BR_WAIT_LIMIT));
        stim = idle_stim();
        if ($urandom_range(1) == 1) begin
          next_slot(wa, wd, in_operand, next_pc);
          stim.retire_valid = 1'b1;
          stim.wa = wa;
          stim.wd = wd;
          stim.zero = ec_shadow_tb_pkg::spec_zero(wd);
          stim.in_operand = in_operand;
          retire_reference(wa, wd, next_pc);
        end
        // The stream is correct up to here, so PC and vpc agree: the PC cause
        // can come only from the taken compare, and a retirement in the same
        // cycle is a correct slot, so write address and data agree.
        if (chk_machine.pc != stim.vpc)
          report_error("bench: br-taken-flag injection where PC and vpc already differ");
        stim.br_taken = !stim.br_taken;
        if (variant[0]) begin
          br_dropped++;
          if (stim.retire_valid) br_dropped_retire++;
        end else begin
          br_spurious++;
          if (stim.retire_valid) br_spurious_retire++;
        end
        expected_first = 4'b0100;
      end
      default: begin
        // Virtual PC corrupted for one cycle, in a gap or a retirement.
        if ($urandom_range(1) == 1) begin
          next_slot(wa, wd, in_operand, next_pc);
          stim.retire_valid = 1'b1;
          stim.wa = wa;
          stim.wd = wd;
          stim.zero = ec_shadow_tb_pkg::spec_zero(wd);
          stim.in_operand = in_operand;
          retire_reference(wa, wd, next_pc);
        end
        stim.vpc = stim.vpc ^ 6'($urandom_range(1, 63));
        expected_first = 4'b0100;
      end
    endcase
    inj_done[kind]++;
    apply_cycle(stim, predicted);

    // Causes that the specification fixes for the injection cycle itself.
    if (kind != ec_shadow_tb_pkg::INJ_EXTRA && predicted != expected_first) begin
      report_error($sformatf(
                   "bench: %s predicted causes %b, specification gives %b",
                   ec_shadow_tb_pkg::kind_name(
                       kind
                   ),
                   predicted,
                   expected_first
                   ));
    end
    detected = (predicted != 4'd0);
    waited   = 0;
    if (kind == ec_shadow_tb_pkg::INJ_DROP) begin
      // The next cycle's vpc has moved past the dropped slot unless it branched to itself.
      // A zero result (every branch to itself) leaves BR taken with the checker's
      // flag clear, so the PC compare fires in that cycle either way, together
      // with any wa/wd compare of a retirement in the same cycle.
      stream_cycle(1'b0, 1'b0, predicted);
      waited = 1;
      if (predicted[2] != ((next_pc != dropped_pc) || dropped_zero)) begin
        report_error($sformatf(
                     "bench: dropped slot at pc %0d, next pc %0d, zero result %0d, predicted causes %b",
                     dropped_pc,
                     next_pc,
                     dropped_zero,
                     predicted
                     ));
      end
      detected = (predicted != 4'd0);
    end
    while (!detected && waited < DETECT_WINDOW) begin
      stream_cycle(1'b0, 1'b0, predicted);
      waited++;
      detected = (predicted != 4'd0);
    end
    if (detected) begin
      inj_detected[kind]++;
      inj_cause[kind][predicted]++;
      if (waited > inj_latency_max[kind]) inj_latency_max[kind] = waited;
    end else begin
      inj_masked[kind]++;
    end
    // The checker keeps writing and stepping while it disagrees; keep checking.
    repeat ($urandom_range(0, 3)) stream_cycle(1'b0, 1'b0, predicted);
    load_cycle(1'b1);
    if (!ref_machine.same_as(chk_machine))
      report_error("bench: resynchronizing load left the models apart");
  endtask

  initial begin
    int unsigned seed, cycles, injections, kind, load_cases;
    bit [ec_shadow_tb_pkg::NUM_KINDS-1:0] kind_mask;
    string mode, kinds;
    bit [3:0] predicted;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "clean";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("injections=%d", injections)) injections = 400;
    if (!$value$plusargs("inject=%s", kinds)) kinds = "all";
    if (!$value$plusargs("load_cases=%d", load_cases)) load_cases = 40;
    void'($urandom(seed));
    process::self().srandom(seed);
    watchdog_limit = (mode == "inject") ? injections * 120 + 2000 : cycles * 2 + 2000;
    watchdog_limit += load_cases * 40;

    case (kinds)
      "wa": kind_mask = 7'b0000001;
      "wd": kind_mask = 7'b0000010;
      "drop": kind_mask = 7'b0000100;
      "extra": kind_mask = 7'b0001000;
      "pc": kind_mask = 7'b0010000;
      "zero": kind_mask = 7'b0100000;
      "br": kind_mask = 7'b1000000;
      default: kind_mask = 7'b1111111;
    endcase

    for (int k = 0; k < 8; k++) safe_values[k] = TB_CFG.safe_out[k];
    ref_machine = new(safe_values);
    chk_machine = new(safe_values);
    gen = new();
    for (int b = 0; b < 2; b++) refill_bank(1'(b));
    cov_bank_refill = 0;
    gap_left = 0;
    last_valid = 1'b0;
    last_taken = 1'b0;
    pipe_br_taken = 1'b0;
    pipe_retired_zero = 1'b0;
    chk_taken = 1'b0;

    // Random initial state, then reset asserted asynchronously before the
    // first clock edge; the register file must reach its reset values at once.
    rst_n = 1'b1;
    retire = '0;
    load = 1'b0;
    clear = 1'b0;
    load_pc = '0;
    load_bank = 1'b0;
    vpc = '0;
    br_taken = 1'b0;
    reset_in_operation();
    load_cycle(1'($urandom));

    // Directed load cycles with a PC difference, from synchronized models;
    // every other round of the five cases adds a taken-flag difference.
    for (int n = 0; n < int'(load_cases); n++) begin
      repeat ($urandom_range(2, 8)) stream_cycle(1'b1, 1'b1, predicted);
      case (n % 5)
        0: directed_pc_into_load(1'b1, (n / 5) % 2 == 1);
        1: directed_pc_into_load(1'b0, (n / 5) % 2 == 1);
        default: directed_retire_in_load(n % 5 - 2, (n / 5) % 2 == 1);
      endcase
    end

    if (mode == "inject") begin
      for (int n = 0; n < int'(injections); n++) begin
        repeat ($urandom_range(3, 40)) stream_cycle(1'b1, 1'b1, predicted);
        do kind = $urandom_range(ec_shadow_tb_pkg::NUM_KINDS - 1); while (!kind_mask[kind]);
        run_injection(kind);
        if ($urandom_range(99) < 2) begin
          reset_in_operation();
          load_cycle(1'($urandom));
        end
      end
    end else begin
      for (int n = 0; n < int'(cycles); n++) begin
        stream_cycle(1'b1, 1'b1, predicted);
        if ($urandom_range(2999) == 0) begin
          reset_in_operation();
          load_cycle(1'($urandom));
        end
      end
    end

    $display("COVER retirements %0d, gap cycles %0d, taken branches %0d, branches to self %0d",
             cov_retire, cov_gap, cov_taken, cov_self_branch);
    $display(
        "COVER IN reads %0d, IN writes %0d, OUT reads %0d, OUT writes %0d, checked OUT writes %0d",
        cov_in_read, cov_in_write, cov_out_read, cov_out_write, cov_checked_out);
    $display(
        "COVER loads %0d (with clear %0d, in a retirement cycle %0d), resets %0d, bank refills %0d",
        cov_load, cov_load_clear, cov_load_retire, cov_reset, cov_bank_refill);
    for (int f = 0; f < 16; f++) begin
      $display("COVER ALU function %0d retired %0d", f, cov_func[f]);
      if (cov_func[f] == 0) report_error($sformatf("cover: ALU function %0d never retired", f));
    end
    $display(
        "COVER load cycles with a PC difference %0d (with a retirement %0d, wa/wd flagged in %0d, checked OUT write in %0d)",
        cov_load_pc_diff, cov_load_pc_diff_retire, cov_load_pc_diff_flagged,
        cov_load_pc_diff_out_write);
    $display(
        "COVER directed PC difference into a load: checker left behind %0d, wrong vpc %0d, silent cycles after the load %0d",
        dir_left_behind, dir_vpc_wrong, dir_silent_after);
    $display(
        "COVER directed retirement in a load cycle: wa corrupted %0d, wd corrupted %0d, agreeing %0d",
        dir_retire_in_load[0], dir_retire_in_load[1], dir_retire_in_load[2]);
    if (load_cases >= 5 && (dir_left_behind == 0 || dir_vpc_wrong == 0 ||
        dir_retire_in_load[0] == 0 || dir_retire_in_load[1] == 0 || dir_retire_in_load[2] == 0 ||
        cov_load_pc_diff_flagged == 0))
      report_error("cover: a directed load case was never reached");
    if (cov_load_pc_diff == 0) report_error("cover: no load cycle with a PC difference");
    $display(
        "COVER BR taken cycles %0d (with a retirement in the same cycle %0d), load cycles with a taken-flag difference %0d, resets clearing a set checker taken flag %0d",
        cov_br_taken, cov_br_taken_retire, cov_load_taken_diff, cov_reset_taken);
    if (cov_br_taken == 0 || cov_br_taken == cov_br_taken_retire)
      report_error("cover: no BR taken cycle, or none without a retirement");
    if (load_cases >= 10 && cov_load_taken_diff == 0)
      report_error("cover: no load cycle with a taken-flag difference");
    if (cov_taken == 0 || cov_in_read == 0 || cov_in_write == 0 || cov_checked_out == 0 ||
        cov_load_clear == 0 || cov_load == cov_load_clear || cov_reset == 0)
      report_error("cover: a stream cover point was never reached");
    if (mode == "inject") begin
      $display("COVER extra-retirement variants: next %0d, stale %0d, fall-through %0d, random %0d",
               extra_variant[0], extra_variant[1], extra_variant[2], extra_variant[3]);
      if (kind_mask[ec_shadow_tb_pkg::INJ_ZERO]) begin
        $display(
            "COVER zero-flag injections: flag raised on a non-zero result %0d, dropped on a zero result %0d, target pc + 1 %0d",
            zero_raised, zero_dropped, zero_next_target);
        if (zero_raised == 0 || zero_dropped == 0 || zero_next_target == 0)
          report_error("cover: a zero-flag injection case was never reached");
      end
      if (kind_mask[ec_shadow_tb_pkg::INJ_DROP]) begin
        $display(
            "COVER dropped retirements of a branch to itself (vpc unmoved, the taken compare fires) %0d",
            drop_self_branch);
        if (drop_self_branch == 0)
          report_error("cover: no dropped retirement of a branch to itself");
      end
      if (kind_mask[ec_shadow_tb_pkg::INJ_BR]) begin
        $display(
            "COVER br-taken-flag injections: spurious %0d (with a retirement %0d), dropped %0d (with a retirement %0d)",
            br_spurious, br_spurious_retire, br_dropped, br_dropped_retire);
        if (br_spurious_retire == 0 || br_spurious == br_spurious_retire ||
            br_dropped_retire == 0 || br_dropped == br_dropped_retire)
          report_error("cover: a br-taken-flag injection case was never reached");
      end
      for (int k = 0; k < int'(ec_shadow_tb_pkg::NUM_KINDS); k++) begin
        if (kind_mask[k]) begin
          $display(
              "COVER injection %s: injected %0d, detected %0d, masked %0d, worst detection delay %0d cycles",
              ec_shadow_tb_pkg::kind_name(k), inj_done[k], inj_detected[k], inj_masked[k],
              inj_latency_max[k]);
          for (int c = 1; c < 16; c++) begin
            if (inj_cause[k][c] != 0) begin
              $display("COVER injection %s: first causes pc/wd/wa=%03b %0d times",
                       ec_shadow_tb_pkg::kind_name(k), 3'(c), inj_cause[k][c]);
            end
          end
          if (inj_detected[k] == 0) begin
            report_error($sformatf(
                         "cover: injection %s never exercised", ec_shadow_tb_pkg::kind_name(k)));
          end
        end
      end
    end
    results.finish($sformatf(" over %0d cycles, seed %0d", cycle_count, seed));
  end

endmodule
