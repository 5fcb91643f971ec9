// Unit bench of ec_prog_store against a model of the specified store: both
// read ports on both banks around every edge, every guard case at judgement,
// the write register (landing one edge later, the second check at the write
// edge with bank-bit upsets, a write in flight when reset asserts), prog_err_o
// one cycle after each drop, and random traffic with resets in operation.
module tb_ec_prog_store;

  localparam int unsigned NUM_RANDOM_CYCLES = 6000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned WORDS = ec_pkg::PROG_DEPTH;
  localparam int unsigned BANKS = ec_pkg::NBANKS;
  localparam int unsigned BANK_PAIRS = 4;
  localparam int unsigned MAX_RESET_EDGES = 3;
  // What the specification expects of a write at its write edge.
  localparam bit LANDS = 1'b1;
  localparam bit DROPPED = 1'b0;

  // VPI access to a flop by hierarchical name, to flip a bit between edges
  // (the upset machinery the upset campaigns use).
  import "DPI-C" function int cmn_upset_open(input string name);
  import "DPI-C" function void cmn_upset_flip(
    input int id,
    input int bit_index
  );

  // The guard inputs of one cycle: the machines' banks, whether the engine
  // has started, and the pending switch with its bank.
  typedef struct packed {
    logic started;
    logic bank_of_a;
    logic bank_of_b;
    logic pending;
    logic pending_bank;
  } guard_t;

  // The model's write register: an accepted write between its judgement and
  // its write edge, with the bank bit held twice (they differ only after an
  // upset the bench flips into one of them).
  typedef struct packed {
    logic           valid;
    logic           bank;
    logic           bank_copy;
    ec_pkg::pc_t    addr;
    ec_pkg::instr_t data;
  } model_write_t;

  logic clk;
  logic rst_n;
  ec_pkg::prog_req_t prog_req;
  logic prog_err;
  logic a_bank;
  ec_pkg::pc_t a_addr;
  ec_pkg::instr_t a_data;
  logic b_bank;
  ec_pkg::pc_t b_addr;
  ec_pkg::instr_t b_data;
  logic guard_started;
  logic guard_pending;
  logic guard_pending_bank;

  int unsigned accepted_writes;
  int unsigned dropped_writes;
  int unsigned back_to_back_drops;
  int unsigned drop_reason_active;
  int unsigned drop_reason_pending;
  int unsigned late_drops;
  int unsigned late_reason_active;
  int unsigned late_reason_copies;
  int unsigned landed_writes;
  int unsigned landed_in_reset;
  int unsigned landed_while_pending;
  int unsigned resets;
  int unsigned directed_late_dropped;
  int unsigned directed_late_landed;
  int unsigned directed_reset_cases;
  int unsigned directed_cases;
  // The directed case under way counts the failures of its own expectations;
  // a case that had any is listed by name at the end.
  int unsigned case_errors;
  string failed_cases[$];

  // Model store, its write register and the expected prog_err_o of the
  // current cycle.
  ec_pkg::instr_t model_store[BANKS][WORDS];
  bit model_known[BANKS][WORDS];
  model_write_t model_write;
  bit model_err;
  bit model_err_known;
  bit last_dropped;

  ec_prog_store u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .prog_req_i          (prog_req),
      .prog_err_o          (prog_err),
      .a_bank_i            (a_bank),
      .a_addr_i            (a_addr),
      .a_data_o            (a_data),
      .b_bank_i            (b_bank),
      .b_addr_i            (b_addr),
      .b_data_o            (b_data),
      .guard_started_i     (guard_started),
      .guard_pending_i     (guard_pending),
      .guard_pending_bank_i(guard_pending_bank)
  );

  // A long half period leaves room for the reads of all four bank pairs
  // between an edge and the next change of the inputs.
  ec_tb_clock #(
      .HALF_PERIOD(20)
  ) u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(WATCHDOG_CYCLES),
      .clk_o           (clk)
  );

  ec_tb_pkg::ec_tb_report results = new(MAX_REPORTS);

  // The part of the run under way, and the errors counted in each part: the
  // summary at the end names which cases failed beyond the printed lines.
  string section;
  int unsigned section_errors[string];

  // The error line names the part of the run, the cycle and the time of the
  // failing check.
  function automatic void report(string message);
    if (section_errors.exists(section)) section_errors[section]++;
    else section_errors[section] = 1;
    results.error($sformatf("cycle %0d t=%0t: %s: %s", u_clock.cycle_count, $time, section, message
                  ));
  endfunction

  // The guard of the specification, on the guard inputs of the current
  // cycle: a bank either machine runs once started, and a pending switch's
  // bank, are protected.
  function automatic bit bank_active(logic bank);
    return guard_started && (bank == a_bank || bank == b_bank);
  endfunction

  function automatic bit bank_pending(logic bank);
    return guard_pending && bank == guard_pending_bank;
  endfunction

  // The model takes every rising edge, whichever task is driving, so no
  // edge the design sees goes unmodelled. The stimulus changes its inputs
  // only away from the rising edge, so the model reads them settled.
  always @(posedge clk) model_edge();

  // At each edge: the write judged at the edge before meets the second check
  // and lands unless its two bank bits differ or its bank is now run by
  // either machine once started (in reset too: the register has no reset).
  // A switch's pending bank is not checked again. Then the request of this
  // cycle is judged; in reset none may be presented and prog_err_o is held
  // low.
  function automatic void model_edge();
    bit in_reset;
    bit late_active;
    bit late_copies;
    bit late_drop;
    bit judged_drop;
    in_reset  = (rst_n !== 1'b1);
    late_drop = 1'b0;
    if (model_write.valid) begin
      late_active = bank_active(model_write.bank);
      late_copies = model_write.bank != model_write.bank_copy;
      late_drop   = late_active || late_copies;
      if (late_drop) begin
        late_drops++;
        if (late_active) late_reason_active++;
        if (late_copies) late_reason_copies++;
      end else begin
        landed_writes++;
        if (in_reset) landed_in_reset++;
        if (bank_pending(model_write.bank)) landed_while_pending++;
        model_store[model_write.bank][model_write.addr] = model_write.data;
        model_known[model_write.bank][model_write.addr] = 1'b1;
      end
    end
    model_write.valid = 1'b0;
    if (in_reset) begin
      if (prog_req.valid !== 1'b0) report("bench fault: a program write presented in reset");
      model_err = 1'b0;
      last_dropped = 1'b0;
      return;
    end
    judged_drop = 1'b0;
    if (prog_req.valid) begin
      judged_drop = bank_active(prog_req.bank) || bank_pending(prog_req.bank);
      if (judged_drop) begin
        dropped_writes++;
        if (bank_active(prog_req.bank)) drop_reason_active++;
        if (bank_pending(prog_req.bank)) drop_reason_pending++;
      end else begin
        accepted_writes++;
        model_write.valid = 1'b1;
        model_write.bank = prog_req.bank;
        model_write.bank_copy = prog_req.bank;
        model_write.addr = prog_req.addr;
        model_write.data = prog_req.data;
      end
    end
    if ((judged_drop || late_drop) && last_dropped) back_to_back_drops++;
    last_dropped = judged_drop || late_drop;
    model_err = judged_drop || late_drop;
  endfunction

  function automatic void check_port(string name, logic bank, ec_pkg::pc_t addr,
                                     ec_pkg::instr_t data, string where);
    if (!model_known[bank][addr]) return;
    results.checks++;
    if (data !== model_store[bank][addr]) begin
      report($sformatf(
             "%s: port %s bank %0d addr %0d read %h, expected %h",
             where,
             name,
             bank,
             addr,
             data,
             model_store[bank][addr]
             ));
    end
  endfunction

  // Reads both ports at their addresses on all four bank pairs, then puts the
  // machines' banks back: the guard samples them only at the edge.
  task automatic check_outputs(string where);
    logic saved_a_bank;
    logic saved_b_bank;
    saved_a_bank = a_bank;
    saved_b_bank = b_bank;
    for (int bank_pair = 0; bank_pair < BANK_PAIRS; bank_pair++) begin
      a_bank = bank_pair[0];
      b_bank = bank_pair[1];
      #1;
      check_port("A", a_bank, a_addr, a_data, where);
      check_port("B", b_bank, b_addr, b_data, where);
    end
    a_bank = saved_a_bank;
    b_bank = saved_b_bank;
    if (model_err_known) begin
      results.checks++;
      if (prog_err !== model_err) begin
        report($sformatf("%s: prog_err_o %b, expected %b", where, prog_err, model_err));
      end
    end
  endtask

  // One cycle: the request after the falling edge, checks before and after
  // the rising edge (a write shows on the read ports only after it).
  task automatic one_cycle(logic write, logic bank, ec_pkg::pc_t addr, ec_pkg::instr_t data);
    @(negedge clk);
    prog_req.valid = write;
    prog_req.bank  = bank;
    prog_req.addr  = addr;
    prog_req.data  = data;
    #1;
    check_outputs("before the edge");
    @(posedge clk);
    #1;
    check_outputs("after the edge");
  endtask

  // The guard inputs change at once, between edges, and apply at the next
  // edge: to the request of the coming cycle (judgement) and to the write
  // judged at the edge before (second check).
  task automatic set_guard(logic started, logic bank_of_a, logic bank_of_b, logic pending,
                           logic pending_bank);
    guard_started = started;
    a_bank = bank_of_a;
    b_bank = bank_of_b;
    guard_pending = pending;
    guard_pending_bank = pending_bank;
  endtask

  task automatic apply_guard(guard_t guard_state);
    set_guard(guard_state.started, guard_state.bank_of_a, guard_state.bank_of_b,
              guard_state.pending, guard_state.pending_bank);
  endtask

  function automatic guard_t make_guard(logic started, logic bank_of_a, logic bank_of_b,
                                        logic pending, logic pending_bank);
    guard_t guard_state;
    guard_state.started = started;
    guard_state.bank_of_a = bank_of_a;
    guard_state.bank_of_b = bank_of_b;
    guard_state.pending = pending;
    guard_state.pending_bank = pending_bank;
    return guard_state;
  endfunction

  // Idle cycles; port B watches the word the write register lands.
  task automatic idle(int count);
    repeat (count) begin
      if (model_write.valid) b_addr = model_write.addr;
      one_cycle(1'b0, 1'b0, '0, '0);
    end
  endtask

  // Presents a write with port A on its word (so a dropped write's untouched
  // word is read back) and port B on the word landing at this edge.
  task automatic present_write(logic bank, ec_pkg::pc_t addr, ec_pkg::instr_t data);
    a_addr = addr;
    b_addr = model_write.valid ? model_write.addr : addr;
    one_cycle(1'b1, bank, addr, data);
  endtask

  // As present_write, but half the time the pipeline's bank moves to the
  // written bank in the same cycle (this also moves the guard between a
  // write's judgement and its write edge).
  task automatic write_and_watch(logic bank, ec_pkg::pc_t addr, ec_pkg::instr_t data);
    if ($urandom_range(1, 0) == 0) a_bank = bank;
    present_write(bank, addr, data);
  endtask

  // Reads every word of both banks through both ports, one cycle a word.
  task automatic sweep(string where);
    for (int addr = 0; addr < WORDS; addr++) begin
      a_addr = ec_pkg::pc_t'(addr);
      b_addr = ec_pkg::pc_t'(WORDS - 1 - addr);
      one_cycle(1'b0, 1'b0, '0, '0);
    end
    $display("tb_ec_prog_store: swept both banks %s", where);
  endtask

  // One word read through both ports, against the value a directed case
  // expects from the specification; the machines' banks are put back.
  task automatic expect_word(string where, logic bank, ec_pkg::pc_t addr, ec_pkg::instr_t expected);
    logic saved_a_bank;
    logic saved_b_bank;
    ec_pkg::pc_t saved_a_addr;
    ec_pkg::pc_t saved_b_addr;
    saved_a_bank = a_bank;
    saved_b_bank = b_bank;
    saved_a_addr = a_addr;
    saved_b_addr = b_addr;
    a_bank = bank;
    b_bank = bank;
    a_addr = addr;
    b_addr = addr;
    #1;
    results.checks++;
    if (a_data !== expected || b_data !== expected) begin
      case_errors++;
      report($sformatf(
             "%s: bank %0d addr %0d read %h (A) %h (B), expected %h",
             where,
             bank,
             addr,
             a_data,
             b_data,
             expected
             ));
    end
    a_bank = saved_a_bank;
    b_bank = saved_b_bank;
    a_addr = saved_a_addr;
    b_addr = saved_b_addr;
  endtask

  function automatic void expect_err(string where, logic expected);
    results.checks++;
    if (prog_err !== expected) begin
      case_errors++;
      report($sformatf("%s: prog_err_o %b, expected %b", where, prog_err, expected));
    end
  endfunction

  function automatic void case_done(string label);
    directed_cases++;
    if (case_errors != 0) begin
      failed_cases.push_back($sformatf("%s (%0d of its checks)", label, case_errors));
    end
    case_errors = 0;
  endfunction

  function automatic ec_pkg::instr_t random_word();
    return ec_pkg::instr_t'($urandom);
  endfunction

  // A word other than the one stored, so that a landing shows.
  function automatic ec_pkg::instr_t new_word_for(logic bank, ec_pkg::pc_t addr);
    ec_pkg::instr_t word;
    if (!model_known[bank][addr]) report("bench fault: a directed case on an unloaded word");
    do word = random_word(); while (word == model_store[bank][addr]);
    return word;
  endfunction

  function automatic ec_pkg::pc_t random_addr();
    return ec_pkg::pc_t'($urandom_range(WORDS - 1, 0));
  endfunction

  // Asserts rst_ni between edges, in a cycle with no request (a write judged
  // at the edge before is still in the register), holds it for
  // edges_in_reset rising edges and releases it between edges. The switch
  // controllers' started and pending flags reset with it, as at the top level.
  task automatic reset_mid_cycle(int unsigned edges_in_reset);
    @(negedge clk);
    prog_req.valid = 1'b0;
    repeat ($urandom_range(5, 1)) #1;
    rst_n = 1'b0;
    guard_started = 1'b0;
    guard_pending = 1'b0;
    model_err = 1'b0;
    model_err_known = 1'b1;
    last_dropped = 1'b0;
    #1;
    results.checks++;
    if (prog_err !== 1'b0) report("prog_err_o not cleared by reset in the same time step");
    check_outputs("in reset, before its first edge");
    repeat (edges_in_reset) begin
      @(posedge clk);
      #1;
      check_outputs("in reset, after an edge");
    end
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check_outputs("reset released");
    @(posedge clk);
    #1;
    check_outputs("first edge after the release");
    resets++;
  endtask

  // Expects prog_err_o high in exactly the cycles after the dropped writes
  // of a burst: checked by the model cycle by cycle, and here as a count.
  task automatic drop_burst(int length, logic bank);
    int pulses;
    pulses = 0;
    for (int index = 0; index < length; index++) begin
      present_write(bank, random_addr(), random_word());
      if (prog_err === 1'b1) pulses++;
    end
    idle(2);
    results.checks++;
    if (pulses != length) begin
      report($sformatf("burst of %0d dropped writes gave %0d cycles of prog_err_o", length, pulses
             ));
    end
  endtask

  // A write judged against the guard of its cycle: prog_err_o in the next
  // cycle exactly when the specification drops it; after its write edge (the
  // same guard) the word is new if accepted, unchanged if dropped.
  task automatic judged_case(string name, guard_t guard_state, logic bank, bit expect_drop);
    ec_pkg::pc_t addr;
    ec_pkg::instr_t old_word;
    ec_pkg::instr_t new_word;
    apply_guard(guard_state);
    addr = random_addr();
    old_word = model_store[bank][addr];
    new_word = new_word_for(bank, addr);
    present_write(bank, addr, new_word);
    expect_err($sformatf("%s, bank %0d: the cycle after", name, bank), expect_drop);
    expect_word($sformatf("%s, bank %0d: after the judgement edge", name, bank), bank, addr,
                old_word);
    idle(1);
    expect_err($sformatf("%s, bank %0d: two cycles after", name, bank), 1'b0);
    expect_word($sformatf("%s, bank %0d: after the write edge", name, bank), bank, addr,
                expect_drop ? old_word : new_word);
    case_done($sformatf(
              "judgement, %s, started %0d, machine banks %0d and %0d, pending %0d on bank %0d, %s",
              name,
              guard_state.started,
              guard_state.bank_of_a,
              guard_state.bank_of_b,
              guard_state.pending,
              guard_state.pending_bank,
              $sformatf(
                  "write to bank %0d", bank
              )
              ));
  endtask

  // Second check: a write accepted under at_judgement meets at_write at its
  // write edge. Not yet in its bank after the judgement edge; after the write
  // edge in its bank (expect_land) or dropped with prog_err_o in the next
  // cycle; quiet and unchanged a cycle later.
  task automatic second_check_case(string name, guard_t at_judgement, guard_t at_write, logic bank,
                                   bit expect_land);
    ec_pkg::pc_t addr;
    ec_pkg::instr_t old_word;
    ec_pkg::instr_t new_word;
    string label;
    label = $sformatf("second check, %s, bank %0d", name, bank);
    apply_guard(at_judgement);
    idle(1);
    addr = random_addr();
    old_word = model_store[bank][addr];
    new_word = new_word_for(bank, addr);
    present_write(bank, addr, new_word);
    expect_err({label, ": accepted at judgement, no prog_err_o"}, 1'b0);
    expect_word({label, ": after the judgement edge (in the register)"}, bank, addr, old_word);
    apply_guard(at_write);
    idle(1);
    expect_err({label, ": the cycle after the write edge"}, !expect_land);
    expect_word({label, ": after the write edge"}, bank, addr, expect_land ? new_word : old_word);
    idle(1);
    expect_err({label, ": two cycles after the write edge"}, 1'b0);
    expect_word({label, ": a cycle later"}, bank, addr, expect_land ? new_word : old_word);
    if (expect_land) directed_late_landed++;
    else directed_late_dropped++;
    case_done(label);
  endtask

  // Cycle 0 of a switch to the written bank: the write is judged with no
  // switch pending, accepted and lands at the end of cycle 1, while a second
  // write to that bank judged in cycle 1 (now pending) is dropped.
  task automatic switch_cycle0_case(logic started, logic bank);
    ec_pkg::pc_t first_addr;
    ec_pkg::pc_t second_addr;
    ec_pkg::instr_t first_old;
    ec_pkg::instr_t first_new;
    ec_pkg::instr_t second_old;
    ec_pkg::instr_t second_new;
    string label;
    label = $sformatf("cycle-0 write, started %0d, bank %0d", started, bank);
    apply_guard(make_guard(started, ~bank, ~bank, 1'b0, bank));
    idle(1);
    first_addr  = random_addr();
    second_addr = first_addr + 1'b1;
    first_old   = model_store[bank][first_addr];
    second_old  = model_store[bank][second_addr];
    first_new   = new_word_for(bank, first_addr);
    second_new  = new_word_for(bank, second_addr);
    present_write(bank, first_addr, first_new);
    expect_err({label, ": accepted in cycle 0"}, 1'b0);
    expect_word({label, ": after cycle 0"}, bank, first_addr, first_old);
    apply_guard(make_guard(started, ~bank, ~bank, 1'b1, bank));
    present_write(bank, second_addr, second_new);
    expect_err({label, ": cycle-1 write to the pending bank dropped"}, 1'b1);
    expect_word({label, ": cycle-0 write landed at the end of cycle 1"}, bank, first_addr,
                first_new);
    idle(1);
    expect_err({label, ": one pulse only"}, 1'b0);
    expect_word({label, ": cycle-1 write not landed"}, bank, second_addr, second_old);
    expect_word({label, ": cycle-0 write kept"}, bank, first_addr, first_new);
    directed_late_landed++;
    case_done(label);
  endtask

  // An upset in one of the write register's two bank bits between judgement
  // and write (flipped through VPI in the flops the interface names): the
  // write is dropped at its write edge with prog_err_o in the next cycle, and
  // neither bank changes. Halted with a switch to the other bank pending, so
  // that only the bank-bit compare stands between a flipped bank bit and the
  // bank the switch will activate. The store's own and the bound assertions
  // assume no upset and stand down for these cycles.
  task automatic bank_bit_upset_case(logic bank, bit flip_copy);
    ec_pkg::pc_t addr;
    ec_pkg::instr_t old_word;
    ec_pkg::instr_t other_word;
    ec_pkg::instr_t new_word;
    int flop_id;
    string label;
    if (flip_copy) label = $sformatf("bank-bit upset in the copy, bank %0d", bank);
    else label = $sformatf("bank-bit upset in the bank bit, bank %0d", bank);
    apply_guard(make_guard(1'b0, bank, bank, 1'b1, ~bank));
    idle(1);
    addr = random_addr();
    old_word = model_store[bank][addr];
    other_word = model_store[~bank][addr];
    new_word = new_word_for(bank, addr);
    present_write(bank, addr, new_word);
    expect_err({label, ": accepted at judgement"}, 1'b0);
    expect_word({label, ": in the register"}, bank, addr, old_word);
    $assertoff(0, u_dut);
    u_dut.u_guard_sva.upset_expected = 1'b1;
    if (flip_copy) flop_id = cmn_upset_open("tb_ec_prog_store.u_dut.write_bank_copy_q");
    else flop_id = cmn_upset_open("tb_ec_prog_store.u_dut.write_bank_q");
    if (flop_id < 0) begin
      report({label, ": bank flop not found through VPI"});
    end else begin
      cmn_upset_flip(flop_id, 0);
      if (flip_copy) model_write.bank_copy = ~bank;
      else model_write.bank = ~bank;
    end
    idle(1);
    expect_err({label, ": dropped at the write edge"}, 1'b1);
    expect_word({label, ": its bank unchanged"}, bank, addr, old_word);
    expect_word({label, ": the other bank unchanged"}, ~bank, addr, other_word);
    idle(1);
    expect_err({label, ": one pulse only"}, 1'b0);
    expect_word({label, ": its bank still unchanged"}, bank, addr, old_word);
    expect_word({label, ": the other bank still unchanged"}, ~bank, addr, other_word);
    u_dut.u_guard_sva.upset_expected = 1'b0;
    $asserton(0, u_dut);
    directed_late_dropped++;
    case_done(label);
  endtask

  // A write accepted in the cycle before rst_ni falls (between edges) is
  // still in the register in reset, lands at the first edge in reset and
  // survives the reset; no request is presented while rst_ni is low.
  task automatic reset_in_flight_case(logic bank, int unsigned edges_in_reset);
    ec_pkg::pc_t addr;
    ec_pkg::instr_t old_word;
    ec_pkg::instr_t new_word;
    string label;
    label = $sformatf("write before reset, bank %0d, %0d edges in reset", bank, edges_in_reset);
    apply_guard(make_guard(1'b1, ~bank, ~bank, 1'b0, 1'b0));
    idle(1);
    addr = random_addr();
    old_word = model_store[bank][addr];
    new_word = new_word_for(bank, addr);
    present_write(bank, addr, new_word);
    expect_err({label, ": accepted"}, 1'b0);
    expect_word({label, ": in the register"}, bank, addr, old_word);
    @(negedge clk);
    prog_req.valid = 1'b0;
    repeat ($urandom_range(5, 1)) #1;
    rst_n = 1'b0;
    guard_started = 1'b0;
    guard_pending = 1'b0;
    model_err = 1'b0;
    last_dropped = 1'b0;
    #1;
    expect_err({label, ": reset asserted"}, 1'b0);
    expect_word({label, ": reset asserted, before its first edge"}, bank, addr, old_word);
    check_outputs({label, ": reset asserted"});
    @(posedge clk);
    #1;
    expect_word({label, ": landed at the first edge in reset"}, bank, addr, new_word);
    check_outputs({label, ": first edge in reset"});
    repeat (edges_in_reset - 1) begin
      @(posedge clk);
      #1;
      expect_word({label, ": later edge in reset"}, bank, addr, new_word);
      expect_err({label, ": in reset"}, 1'b0);
      check_outputs({label, ": later edge in reset"});
    end
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check_outputs({label, ": reset released"});
    @(posedge clk);
    #1;
    check_outputs({label, ": first edge after the release"});
    idle(2);
    expect_word({label, ": kept after the reset"}, bank, addr, new_word);
    expect_err({label, ": no pulse after the reset"}, 1'b0);
    resets++;
    directed_reset_cases++;
    case_done(label);
  endtask

  initial begin
    int seed;
    process stimulus;
    guard_t case_guard;
    guard_t judgement_guard;
    guard_t write_guard;
    logic random_bank_of_a;
    logic this_bank;
    logic other_bank;
    bit expect_drop;
    section = "start";
    accepted_writes = 0;
    dropped_writes = 0;
    back_to_back_drops = 0;
    drop_reason_active = 0;
    drop_reason_pending = 0;
    late_drops = 0;
    late_reason_active = 0;
    late_reason_copies = 0;
    landed_writes = 0;
    landed_in_reset = 0;
    landed_while_pending = 0;
    resets = 0;
    directed_late_dropped = 0;
    directed_late_landed = 0;
    directed_reset_cases = 0;
    directed_cases = 0;
    case_errors = 0;
    model_write = '0;
    model_err = 1'b0;
    model_err_known = 1'b0;
    last_dropped = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int addr = 0; addr < WORDS; addr++) model_known[bank][addr] = 1'b0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_ec_prog_store: seed %0d", seed);

    rst_n = 1'b1;
    prog_req = '0;
    a_bank = 1'b0;
    b_bank = 1'b0;
    a_addr = '0;
    b_addr = '0;
    guard_started = 1'b0;
    guard_pending = 1'b0;
    guard_pending_bank = 1'b0;
    section = "first reset";
    repeat ($urandom_range(3, 1)) @(posedge clk);
    reset_mid_cycle($urandom_range(MAX_RESET_EDGES, 1));

    // Before the first start both banks are writable whatever the banks
    // of the machines: load every word of both banks.
    section = "load before the start";
    for (int addr = 0; addr < WORDS; addr++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        set_guard(1'b0, 1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)), 1'b0, 1'b0);
        write_and_watch(1'(bank), ec_pkg::pc_t'(addr), random_word());
      end
    end
    idle(1);
    sweep("after loading both banks");

    // At judgement, before and after the start: the bank of either machine
    // once started, every pair of machine banks, each target bank.
    section = "judgement, active bank";
    for (int started = 0; started < 2; started++) begin
      for (int bank_pair = 0; bank_pair < BANK_PAIRS; bank_pair++) begin
        for (int target = 0; target < BANKS; target++) begin
          this_bank = 1'(target);
          case_guard = make_guard(1'(started), bank_pair[0], bank_pair[1], 1'b0, 1'b0);
          expect_drop = case_guard.started &&
              (this_bank == case_guard.bank_of_a || this_bank == case_guard.bank_of_b);
          judged_case("active bank", case_guard, this_bank, expect_drop);
        end
      end
    end

    // At judgement: the pending switch's bank, with every pair of machine
    // banks, before and after the start.
    section = "judgement, pending bank";
    for (int started = 0; started < 2; started++) begin
      for (int bank_pair = 0; bank_pair < BANK_PAIRS; bank_pair++) begin
        for (int pending_bank = 0; pending_bank < BANKS; pending_bank++) begin
          for (int target = 0; target < BANKS; target++) begin
            this_bank = 1'(target);
            case_guard =
                make_guard(1'(started), bank_pair[0], bank_pair[1], 1'b1, 1'(pending_bank));
            expect_drop = this_bank == case_guard.pending_bank || (case_guard.started &&
                (this_bank == case_guard.bank_of_a || this_bank == case_guard.bank_of_b));
            judged_case("pending bank", case_guard, this_bank, expect_drop);
          end
        end
      end
    end

    // Second check at the write edge, on each bank: the guard inputs move
    // between judgement and write so that the registered write's bank is run
    // by a machine (dropped), or not (lands: a switch's pending bank is
    // judged only when the write is presented).
    section = "second check at the write edge";
    for (int bank = 0; bank < BANKS; bank++) begin
      this_bank = 1'(bank);
      other_bank = ~this_bank;
      judgement_guard = make_guard(1'b1, other_bank, other_bank, 1'b0, 1'b0);
      write_guard = make_guard(1'b1, this_bank, other_bank, 1'b0, 1'b0);
      second_check_case("pipeline bank moves onto it", judgement_guard, write_guard, this_bank,
                        DROPPED);
      judgement_guard = make_guard(1'b1, other_bank, other_bank, 1'b0, 1'b0);
      write_guard = make_guard(1'b1, other_bank, this_bank, 1'b0, 1'b0);
      second_check_case("checker bank moves onto it", judgement_guard, write_guard, this_bank,
                        DROPPED);
      judgement_guard = make_guard(1'b0, this_bank, this_bank, 1'b0, 1'b0);
      write_guard = make_guard(1'b1, this_bank, this_bank, 1'b0, 1'b0);
      second_check_case("engine starts on it", judgement_guard, write_guard, this_bank, DROPPED);
      judgement_guard = make_guard(1'b0, this_bank, this_bank, 1'b1, other_bank);
      write_guard = make_guard(1'b0, this_bank, this_bank, 1'b1, this_bank);
      second_check_case("pending bank moves onto it, halted", judgement_guard, write_guard,
                        this_bank, LANDS);
      judgement_guard = make_guard(1'b1, other_bank, other_bank, 1'b1, other_bank);
      write_guard = make_guard(1'b1, other_bank, other_bank, 1'b1, this_bank);
      second_check_case("pending bank moves onto it, started", judgement_guard, write_guard,
                        this_bank, LANDS);
      judgement_guard = make_guard(1'b1, other_bank, other_bank, 1'b1, other_bank);
      write_guard = make_guard(1'b1, this_bank, other_bank, 1'b1, this_bank);
      second_check_case("pipeline and pending bank move onto it", judgement_guard, write_guard,
                        this_bank, DROPPED);
      judgement_guard = make_guard(1'b1, other_bank, other_bank, 1'b0, 1'b0);
      write_guard = make_guard(1'b1, other_bank, other_bank, 1'b0, 1'b0);
      second_check_case("guard unchanged", judgement_guard, write_guard, this_bank, LANDS);
      judgement_guard = make_guard(1'b0, other_bank, other_bank, 1'b0, 1'b0);
      write_guard = make_guard(1'b0, this_bank, this_bank, 1'b0, 1'b0);
      second_check_case("machine banks move onto it before the start", judgement_guard, write_guard,
                        this_bank, LANDS);
      judgement_guard = make_guard(1'b0, this_bank, this_bank, 1'b1, other_bank);
      write_guard = make_guard(1'b0, this_bank, this_bank, 1'b1, other_bank);
      second_check_case("other bank pending throughout", judgement_guard, write_guard, this_bank,
                        LANDS);
      judgement_guard = make_guard(1'b0, this_bank, this_bank, 1'b1, other_bank);
      write_guard = make_guard(1'b0, this_bank, this_bank, 1'b0, this_bank);
      second_check_case("switch no longer pending at the write edge", judgement_guard, write_guard,
                        this_bank, LANDS);
      judgement_guard = make_guard(1'b0, other_bank, other_bank, 1'b0, this_bank);
      write_guard = make_guard(1'b0, other_bank, other_bank, 1'b1, this_bank);
      second_check_case("cycle 0 of a switch to it, halted", judgement_guard, write_guard,
                        this_bank, LANDS);
      judgement_guard = make_guard(1'b1, other_bank, other_bank, 1'b0, this_bank);
      write_guard = make_guard(1'b1, other_bank, other_bank, 1'b1, this_bank);
      second_check_case("cycle 0 of a switch to it, started", judgement_guard, write_guard,
                        this_bank, LANDS);
      switch_cycle0_case(1'b0, this_bank);
      switch_cycle0_case(1'b1, this_bank);
      bank_bit_upset_case(this_bank, 1'b0);
      bank_bit_upset_case(this_bank, 1'b1);
    end

    // Back-to-back dropped writes give back-to-back pulses.
    section = "back-to-back drops";
    set_guard(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    drop_burst(1, 1'b0);
    drop_burst(2, 1'b0);
    drop_burst(5, 1'b0);
    // Dropped and accepted writes interleaved.
    for (int index = 0; index < 8; index++) begin
      write_and_watch(1'(index % 2), random_addr(), random_word());
    end
    idle(2);

    // A write in the register when reset asserts lands at the first edge in
    // reset and survives it, on each bank, for one to three edges in reset.
    section = "write in flight at reset";
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int edges = 1; edges <= MAX_RESET_EDGES; edges++) begin
        reset_in_flight_case(1'(bank), edges);
      end
    end

    // Reset keeps the contents and clears a pulse in flight.
    section = "reset with a pulse in flight";
    set_guard(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    present_write(1'b0, random_addr(), random_word());
    reset_mid_cycle($urandom_range(MAX_RESET_EDGES, 1));
    set_guard(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    sweep("after reset");

    // Random traffic.
    section = "random traffic";
    for (int count = 0; count < NUM_RANDOM_CYCLES; count++) begin
      if (count % 16 == 0) begin
        random_bank_of_a = 1'($urandom_range(1, 0));
        // The checker's bank mostly follows the pipeline's, as in operation.
        set_guard(1'($urandom_range(3, 0) != 0), random_bank_of_a, ($urandom_range(3, 0
                  ) == 0) ? 1'($urandom_range(1, 0)) : random_bank_of_a, 1'($urandom_range(3, 0
                  ) == 0), 1'($urandom_range(1, 0)));
      end
      a_bank = ($urandom_range(7, 0) == 0) ? ~a_bank : a_bank;
      a_addr = random_addr();
      b_addr = random_addr();
      if ($urandom_range(299, 0) == 0) begin
        reset_mid_cycle($urandom_range(MAX_RESET_EDGES, 1));
      end else if ($urandom_range(1, 0) == 0) begin
        write_and_watch(1'($urandom_range(1, 0)), random_addr(), random_word());
      end else begin
        one_cycle(1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)), random_addr(), random_word());
      end
    end
    idle(1);
    section = "end of traffic";
    sweep("end of traffic");

    $display(
        "COVER program writes: %0d accepted, %0d dropped (%0d back to back, %0d active bank, %s",
        accepted_writes, dropped_writes, back_to_back_drops, drop_reason_active,
        $sformatf("%0d pending bank)", drop_reason_pending));
    $display(
        "COVER write register: %0d landed (%0d at an edge in reset, %0d while their bank %s",
        landed_writes, landed_in_reset, landed_while_pending,
        $sformatf(
            "was pending), %0d dropped at the write edge (%0d active bank, %0d bank bits differ)",
            late_drops, late_reason_active, late_reason_copies));
    $display(
        "COVER directed: %0d second-check cases dropped, %0d landed; %0d writes in flight at %s",
        directed_late_dropped, directed_late_landed, directed_reset_cases,
        $sformatf("reset; %0d resets", resets));
    if (dropped_writes == 0 || back_to_back_drops == 0 || drop_reason_pending == 0 ||
        drop_reason_active == 0 || late_reason_active == 0 || late_reason_copies == 0 ||
        landed_in_reset == 0 || landed_while_pending == 0) begin
      report("traffic missed a guard case");
    end
    $display("COVER directed cases: %0d run, %0d failed", directed_cases, failed_cases.size());
    foreach (failed_cases[index]) $display("FAILED CASE %s", failed_cases[index]);
    foreach (section_errors[name]) begin
      $display("ERRORS %0d in %s", section_errors[name], name);
    end
    results.finish($sformatf(", seed %0d", seed));
  end

endmodule
