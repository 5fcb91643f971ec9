// Unit bench of wdog_counter: two instances (reset value all ones and a
// small one, so counting through 0 happens right after a reset) against a
// model of the two copies; random loads and reload values (0, 1, small,
// all ones, random), counting through 0, resets in operation, upsets
// planted in either copy; both copies and mismatch_o checked every cycle.
module tb_wdog_counter;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned NUM_DUT = 2;
  localparam wdog_pkg::cnt_t RESET_VALUE[NUM_DUT] = '{24'hFF_FFFF, 24'h00_0006};

  logic clk;
  logic rst_n;
  logic load;
  wdog_pkg::cnt_t reload;
  wdog_pkg::cnt_t cnt[NUM_DUT];
  wdog_pkg::cnt_t cnt_inv[NUM_DUT];
  logic mismatch[NUM_DUT];

  // The second copy has no port (Interfaces, wdog_counter): it is read
  // through its register's name, cnt_inv_q.
  assign cnt_inv[0] = dut_ones.cnt_inv_q;
  assign cnt_inv[1] = dut_small.cnt_inv_q;

  wdog_counter #(
      .RESET_VALUE(RESET_VALUE[0])
  ) dut_ones (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .load_i    (load),
      .reload_i  (reload),
      .cnt_o     (cnt[0]),
      .mismatch_o(mismatch[0])
  );

  wdog_counter #(
      .RESET_VALUE(RESET_VALUE[1])
  ) dut_small (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .load_i    (load),
      .reload_i  (reload),
      .cnt_o     (cnt[1]),
      .mismatch_o(mismatch[1])
  );

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    $assertoff(0, dut_ones);
    $assertoff(0, dut_small);
    @(posedge clk);
    #1;
    // +dut_assertions_off: the bench's own checks alone (used to measure
    // the bench against deliberate test bugs).
    dut_assertions_on = !$test$plusargs("dut_assertions_off");
    if (dut_assertions_on) begin
      $asserton(0, dut_ones);
      $asserton(0, dut_small);
    end
  end

  // Model of the pair (Interfaces, wdog_counter): each copy from its own
  // value only, modulo 2^24.
  class counter_model;
    wdog_pkg::cnt_t reset_value;
    wdog_pkg::cnt_t cnt;
    wdog_pkg::cnt_t cnt_inv;

    function new(wdog_pkg::cnt_t reset_value_in);
      reset_value = reset_value_in;
      reset();
    endfunction

    function void reset();
      cnt = reset_value;
      cnt_inv = ~reset_value;
    endfunction

    function void step(bit load_in, wdog_pkg::cnt_t reload_in);
      if (load_in) begin
        cnt = reload_in;
        cnt_inv = ~reload_in;
      end else begin
        cnt = cnt - 24'd1;
        cnt_inv = cnt_inv + 24'd1;
      end
    endfunction

    function bit mismatch();
      return cnt != ~cnt_inv;
    endfunction
  endclass

  cmn_tb_pkg::cmn_tb_report report;
  counter_model model[NUM_DUT];

  longint unsigned cycles;
  longint unsigned resets;
  longint unsigned loads;
  longint unsigned through_zero;
  longint unsigned upsets;
  longint unsigned mismatch_cycles;
  longint unsigned load_repairs;

  function automatic wdog_pkg::cnt_t pick_reload();
    case ($urandom_range(
        0, 7
    ))
      0: return 24'd0;
      1: return 24'd1;
      2: return 24'hFF_FFFF;
      3: return 24'($urandom());
      default: return 24'($urandom_range(2, 40));
    endcase
  endfunction

  // The design's assertions say that the copies never differ without an
  // upset: they are off from an upset until the pair agrees again for a
  // whole cycle (+dut_assertions_off keeps them off throughout).
  bit dut_assertions_on;
  bit upset_pending;

  task automatic assertions_after_upset();
    bit any_mismatch;
    any_mismatch = 1'b0;
    for (int idx = 0; idx < NUM_DUT; idx++) any_mismatch |= model[idx].mismatch();
    if (upset_pending && !any_mismatch) begin
      upset_pending = 1'b0;
      if (dut_assertions_on) begin
        $asserton(0, dut_ones);
        $asserton(0, dut_small);
      end
    end
  endtask

  // An upset: one bit of one copy of one instance flips between two edges
  // (force, then release: the flop keeps the value until its next edge).
  task automatic plant_upset();
    int unsigned which;
    int unsigned copy;
    int unsigned bit_idx;
    which = $urandom_range(0, NUM_DUT - 1);
    copy = $urandom_range(0, 1);
    bit_idx = $urandom_range(0, wdog_pkg::CNT_W - 1);
    upsets++;
    upset_pending = 1'b1;
    $assertoff(0, dut_ones);
    $assertoff(0, dut_small);
    if (which == 0 && copy == 0) begin
      force dut_ones.cnt_q = model[0].cnt ^ (24'd1 << bit_idx);
      #1 release dut_ones.cnt_q;
    end else if (which == 0) begin
      force dut_ones.cnt_inv_q = model[0].cnt_inv ^ (24'd1 << bit_idx);
      #1 release dut_ones.cnt_inv_q;
    end else if (copy == 0) begin
      force dut_small.cnt_q = model[1].cnt ^ (24'd1 << bit_idx);
      #1 release dut_small.cnt_q;
    end else begin
      force dut_small.cnt_inv_q = model[1].cnt_inv ^ (24'd1 << bit_idx);
      #1 release dut_small.cnt_inv_q;
    end
    if (copy == 0) model[which].cnt ^= 24'd1 << bit_idx;
    else model[which].cnt_inv ^= 24'd1 << bit_idx;
  endtask

  // The message is formed only for a failing check (a run makes millions).
  function void compare(string when, longint unsigned at_cycle);
    for (int idx = 0; idx < NUM_DUT; idx++) begin
      if (cnt[idx] !== model[idx].cnt || cnt_inv[idx] !== model[idx].cnt_inv ||
          mismatch[idx] !== model[idx].mismatch()) begin
        string where;
        where = $sformatf("%s %0d instance %0d", when, at_cycle, idx);
        report.check_equal({where, " cnt_o"}, 64'(cnt[idx]), 64'(model[idx].cnt));
        report.check_equal({where, " cnt_inv_q"}, 64'(cnt_inv[idx]), 64'(model[idx].cnt_inv));
        report.check_equal({where, " mismatch_o"}, 64'(mismatch[idx]), 64'(model[idx].mismatch()));
      end else begin
        report.checks += 3;
      end
      if (model[idx].mismatch()) mismatch_cycles++;
    end
  endfunction

  initial begin
    int unsigned seed;
    int unsigned num_cycles;
    int unsigned load_rate;
    bit upsets_on;
    report = new("wdog_counter");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 100000;
    void'($urandom(seed));
    for (int idx = 0; idx < NUM_DUT; idx++) model[idx] = new(RESET_VALUE[idx]);
    cycles = 0;
    resets = 0;
    loads = 0;
    through_zero = 0;
    upsets = 0;
    mismatch_cycles = 0;
    load_repairs = 0;
    load_rate = 10;
    upset_pending = 1'b0;
    // +upsets: plant upsets in the copies (off: the design's assertions
    // judge every cycle of the run).
    upsets_on = $test$plusargs("upsets");
    // From random initial state: reset low from the start, released
    // between two edges.
    rst_n = 1'b0;
    load = 1'b0;
    reload = '0;
    repeat (3) @(negedge clk);
    compare("in reset", 0);
    rst_n = 1'b1;
    while (cycles < longint'(num_cycles)) begin
      // Middle of a cycle: outputs against the model, then the inputs of
      // the coming edge.
      compare("cycle", cycles);
      assertions_after_upset();
      if ($urandom_range(0, 255) == 0) load_rate = $urandom_range(0, 40);
      load   = $urandom_range(0, 99) < load_rate;
      reload = pick_reload();
      if (upsets_on && $urandom_range(0, 199) == 0) plant_upset();
      if ($urandom_range(0, 4999) == 0) begin
        #1 rst_n = 1'b0;
        resets++;
        for (int idx = 0; idx < NUM_DUT; idx++) model[idx].reset();
        #1 compare("just after the reset asserted in cycle", cycles);
        repeat ($urandom_range(1, 3)) @(negedge clk);
        compare("in reset in cycle", cycles);
        rst_n = 1'b1;
      end
      @(posedge clk);
      cycles++;
      for (int idx = 0; idx < NUM_DUT; idx++) begin
        if (!load && model[idx].cnt == 24'd0) through_zero++;
        if (load && model[idx].mismatch()) load_repairs++;
        model[idx].step(load, reload);
      end
      if (load) loads++;
      @(negedge clk);
    end
    compare("end, cycle", cycles);
    report.finish($sformatf(
                  ", %0d cycles, %0d loads, %0d counts through 0, %0d resets, %0d upsets, %0d mismatch cycles, %0d repairs by a load",
                  cycles,
                  loads,
                  through_zero,
                  resets,
                  upsets,
                  mismatch_cycles,
                  load_repairs
                  ),
                  through_zero > 0 && resets > 0 && (!upsets_on || (upsets > 0 && load_repairs > 0)));
  end

endmodule
