// Unit bench of ec_prog_store: both read ports on both banks, random writes
// against a model store, every write-guard case, the one-cycle prog_err_o
// pulse after each dropped write, contents kept across a dropped write and
// across reset.
module tb_ec_prog_store;

  localparam int unsigned NUM_RANDOM_CYCLES = 6000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned WORDS = ec_pkg::PROG_DEPTH;
  localparam int unsigned BANKS = ec_pkg::NBANKS;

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

  // Model store and the expected prog_err_o of the current cycle.
  ec_pkg::instr_t model_store[BANKS][WORDS];
  bit model_known[BANKS][WORDS];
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

  ec_tb_clock #(
      .HALF_PERIOD(10)
  ) u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(WATCHDOG_CYCLES),
      .clk_o           (clk)
  );

  ec_tb_pkg::ec_tb_report results = new(MAX_REPORTS);

  // The error line names the cycle and time of the failing check.
  function automatic void report(string message);
    results.error($sformatf("cycle %0d t=%0t: %s", u_clock.cycle_count, $time, message));
  endfunction

  // The guard of the specification: a write is dropped when its bank is
  // active in either machine once started, or is a pending switch's bank.
  function automatic bit write_dropped(logic bank);
    return (guard_started && (bank == a_bank || bank == b_bank)) ||
        (guard_pending && bank == guard_pending_bank);
  endfunction

  // The model takes every rising edge, whichever task is driving, so no
  // edge the design sees goes unmodelled. The stimulus changes its inputs
  // only away from the rising edge, so the model reads them settled.
  always @(posedge clk) model_edge();

  function automatic void model_edge();
    bit dropped;
    if (rst_n !== 1'b1) return;
    dropped = 1'b0;
    if (prog_req.valid) begin
      dropped = write_dropped(prog_req.bank);
      if (dropped) begin
        dropped_writes++;
        if (last_dropped) back_to_back_drops++;
        if (guard_started && (prog_req.bank == a_bank || prog_req.bank == b_bank)) begin
          drop_reason_active++;
        end
        if (guard_pending && prog_req.bank == guard_pending_bank) drop_reason_pending++;
      end else begin
        accepted_writes++;
        model_store[prog_req.bank][prog_req.addr] = prog_req.data;
        model_known[prog_req.bank][prog_req.addr] = 1'b1;
      end
    end
    last_dropped = dropped;
    model_err = dropped;
    model_err_known = 1'b1;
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

  function automatic void check_outputs(string where);
    check_port("A", a_bank, a_addr, a_data, where);
    check_port("B", b_bank, b_addr, b_data, where);
    if (model_err_known) begin
      results.checks++;
      if (prog_err !== model_err) begin
        report($sformatf("%s: prog_err_o %b, expected %b", where, prog_err, model_err));
      end
    end
  endfunction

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

  // The guard inputs and read ports change at once, between edges, and
  // apply from the next cycle's request on: waiting for another edge here
  // would present the previous request a second time under the new guard.
  task automatic set_guard(logic started, logic bank_of_a, logic bank_of_b, logic pending,
                           logic pending_bank);
    guard_started = started;
    a_bank = bank_of_a;
    b_bank = bank_of_b;
    guard_pending = pending;
    guard_pending_bank = pending_bank;
  endtask

  task automatic idle(int count);
    repeat (count) one_cycle(1'b0, 1'b0, '0, '0);
  endtask

  // Points both read ports at the word just written (so a dropped write's
  // untouched word is read back) and writes it.
  task automatic write_and_watch(logic bank, ec_pkg::pc_t addr, ec_pkg::instr_t data);
    a_addr = addr;
    b_addr = addr;
    if ($urandom_range(1, 0) == 0) a_bank = bank;
    one_cycle(1'b1, bank, addr, data);
  endtask

  // Reads every word of both banks through both ports.
  task automatic sweep(string where);
    for (int addr = 0; addr < WORDS; addr++) begin
      for (int bank_pair = 0; bank_pair < 4; bank_pair++) begin
        a_bank = bank_pair[0];
        b_bank = bank_pair[1];
        a_addr = ec_pkg::pc_t'(addr);
        b_addr = ec_pkg::pc_t'(WORDS - 1 - addr);
        #1;
        check_port("A", a_bank, a_addr, a_data, where);
        check_port("B", b_bank, b_addr, b_data, where);
      end
    end
  endtask

  task automatic reset_mid_cycle();
    @(negedge clk);
    prog_req.valid = 1'b0;
    repeat ($urandom_range(5, 1)) #1;
    rst_n = 1'b0;
    model_err = 1'b0;
    model_err_known = 1'b1;
    last_dropped = 1'b0;
    #1;
    results.checks++;
    if (prog_err !== 1'b0) report("prog_err_o not cleared by reset in the same time step");
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check_outputs("reset released");
  endtask

  function automatic ec_pkg::instr_t random_word();
    return ec_pkg::instr_t'($urandom);
  endfunction

  // Expects prog_err_o high in exactly the cycles after the dropped writes
  // of a burst: checked by the model cycle by cycle, and here as a count.
  task automatic drop_burst(int length, logic bank);
    int pulses;
    pulses = 0;
    for (int index = 0; index < length; index++) begin
      write_and_watch(bank, ec_pkg::pc_t'($urandom_range(WORDS - 1, 0)), random_word());
      if (prog_err === 1'b1) pulses++;
    end
    one_cycle(1'b0, 1'b0, '0, '0);
    one_cycle(1'b0, 1'b0, '0, '0);
    results.checks++;
    if (pulses != length) begin
      report($sformatf("burst of %0d dropped writes gave %0d cycles of prog_err_o", length, pulses
             ));
    end
  endtask

  initial begin
    int seed;
    process stimulus;
    accepted_writes = 0;
    dropped_writes = 0;
    back_to_back_drops = 0;
    drop_reason_active = 0;
    drop_reason_pending = 0;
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
    repeat ($urandom_range(3, 1)) @(posedge clk);
    reset_mid_cycle();

    // Before the first start both banks are writable whatever the banks
    // of the machines: load every word of both banks.
    for (int addr = 0; addr < WORDS; addr++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        set_guard(1'b0, 1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)), 1'b0, 1'b0);
        write_and_watch(1'(bank), ec_pkg::pc_t'(addr), random_word());
      end
    end
    idle(1);
    sweep("after loading both banks");

    // Started: the bank of either machine is guarded, every combination.
    for (int bank_pair = 0; bank_pair < 4; bank_pair++) begin
      for (int target = 0; target < BANKS; target++) begin
        set_guard(1'b1, bank_pair[0], bank_pair[1], 1'b0, 1'b0);
        write_and_watch(1'(target), ec_pkg::pc_t'($urandom_range(WORDS - 1, 0)), random_word());
        idle(2);
      end
    end

    // Pending switch: its bank is guarded, before and after the start.
    for (int started = 0; started < 2; started++) begin
      for (int pending_bank = 0; pending_bank < BANKS; pending_bank++) begin
        for (int target = 0; target < BANKS; target++) begin
          set_guard(1'(started), 1'(~pending_bank), 1'(~pending_bank), 1'b1, 1'(pending_bank));
          write_and_watch(1'(target), ec_pkg::pc_t'($urandom_range(WORDS - 1, 0)), random_word());
          idle(1);
        end
      end
    end

    // Back-to-back dropped writes give back-to-back pulses.
    set_guard(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    drop_burst(1, 1'b0);
    drop_burst(2, 1'b0);
    drop_burst(5, 1'b0);
    // Dropped and accepted writes interleaved.
    for (int index = 0; index < 8; index++) begin
      write_and_watch(1'(index % 2), ec_pkg::pc_t'($urandom_range(WORDS - 1, 0)), random_word());
    end
    idle(2);

    // Reset keeps the contents and clears a pulse in flight.
    write_and_watch(1'b0, ec_pkg::pc_t'($urandom_range(WORDS - 1, 0)), random_word());
    reset_mid_cycle();
    set_guard(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    sweep("after reset");

    // Random traffic.
    for (int count = 0; count < NUM_RANDOM_CYCLES; count++) begin
      if (count % 16 == 0) begin
        set_guard(1'($urandom_range(3, 0) != 0), 1'($urandom_range(1, 0)), ($urandom_range(3, 0
                  ) == 0) ? 1'($urandom_range(1, 0)) : a_bank, 1'($urandom_range(3, 0) == 0),
                  1'($urandom_range(1, 0)));
      end
      a_bank = ($urandom_range(7, 0) == 0) ? ~a_bank : a_bank;
      a_addr = ec_pkg::pc_t'($urandom_range(WORDS - 1, 0));
      b_addr = ec_pkg::pc_t'($urandom_range(WORDS - 1, 0));
      if ($urandom_range(299, 0) == 0) begin
        reset_mid_cycle();
      end else if ($urandom_range(1, 0) == 0) begin
        write_and_watch(1'($urandom_range(1, 0)), ec_pkg::pc_t'($urandom_range(WORDS - 1, 0)),
                        random_word());
      end else begin
        one_cycle(1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)), ec_pkg::pc_t'($urandom_range(
                  WORDS - 1, 0)), random_word());
      end
    end
    idle(1);
    sweep("end of traffic");

    $display(
        "COVER program writes: %0d accepted, %0d dropped (%0d back to back, %0d active bank, %s",
        accepted_writes, dropped_writes, back_to_back_drops, drop_reason_active,
        $sformatf("%0d pending bank)", drop_reason_pending));
    if (dropped_writes == 0 || back_to_back_drops == 0 || drop_reason_pending == 0) begin
      report("traffic missed a guard case");
    end
    results.finish($sformatf(", seed %0d", seed));
  end

endmodule
