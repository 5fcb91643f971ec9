// Unit bench of ec_switch_ctrl: random four-phase handshakes, early
// release, early release followed by a new request, field changes while
// pending, immediate re-requests, long idle gaps and asynchronous resets,
// every output checked every cycle against a model of the switch timeline,
// and the acknowledge latency measured.
module tb_ec_switch_ctrl;

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned EPISODE_LIMIT = 400;

  typedef enum int unsigned {
    EP_NORMAL = 0,  // valid held until ack, dropped one to four ack cycles later
    EP_EARLY  = 1,  // valid dropped before ack: ack for exactly one cycle
    EP_LONG   = 2,  // valid held long after ack
    EP_REREQ  = 3   // valid low in the drain or load, then high again: a new request
  } episode_e;

  localparam int unsigned NUM_EPISODE_KINDS = 4;
  // Directed re-requests: valid falls in cycle 1 to 5 and rises again in
  // every later cycle up to REREQ_LAST_RISE, past the ack in cycle 6.
  localparam int unsigned REREQ_LAST_RISE = 8;
  localparam int unsigned REREQ_RANDOM_LAST_RISE = 10;

  typedef struct {
    bit bank;
    bit [5:0] entry_pc;
    bit clear;
  } req_fields_t;

  logic clk;
  logic rst_n;
  ec_pkg::cfg_req_t cfg_req;
  logic ack;
  logic fetch_stop;
  logic load;
  ec_pkg::pc_t load_pc;
  logic load_bank;
  logic clear;
  logic pending;
  logic pending_bank;
  logic started;
  ec_pkg::switch_status_t status;

  ec_switch_ctrl #(
      .cfg_req_t(ec_pkg::cfg_req_t)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_req_i     (cfg_req),
      .ack_o         (ack),
      .fetch_stop_o  (fetch_stop),
      .load_o        (load),
      .load_pc_o     (load_pc),
      .load_bank_o   (load_bank),
      .clear_o       (clear),
      .pending_o     (pending),
      .pending_bank_o(pending_bank),
      .started_o     (started),
      .status_o      (status)
  );

  int unsigned watchdog_limit;

  ec_tb_clock u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(watchdog_limit),
      .clk_o           (clk)
  );

  ec_switch_model_pkg::switch_model model;

  int unsigned cycle_count;  // index of the current cycle (rising edges so far)
  bit checking;

  // Reset control.
  bit in_reset;
  int unsigned reset_hold;
  bit reset_seen;  // a reset aborted the current episode
  int unsigned reset_per_mille;
  int reset_at_episode_cycle;  // -1: no targeted reset in this episode
  int unsigned episode_cycle;

  // Acknowledge latency from cycle 0.
  bit waiting_ack;
  int unsigned cycle0;
  int unsigned worst_latency;
  int unsigned n_acked;

  // Cover counts.
  int unsigned cov_episode[NUM_EPISODE_KINDS];
  // Re-request covers: [fall cycle][rise cycle] of the directed sweep.
  int unsigned cov_rereq_cell[6][REREQ_RANDOM_LAST_RISE+1];
  int unsigned cov_rereq_valid_in_ack, cov_rereq_valid_after_ack, cov_rereq_bounce;
  int unsigned cov_rereq_random, cov_rereq_field_change, cov_rereq_second_clear;
  int unsigned cov_ack_one_cycle, cov_reassert, cov_field_change, cov_long_gap;
  int unsigned cov_first_start, cov_with_clear, cov_without_clear, cov_reset_total;
  int unsigned cov_reset_in_state[4];
  int unsigned cov_reset_before_edge, cov_reset_after_edge;

  // The run ends at the tenth error.
  ec_tb_pkg::ec_tb_report results = new(MAX_ERRORS, 1'b1);

  task automatic report_error(input string msg);
    results.error($sformatf(
                  "cycle %0d (model %s, switch cycle %0d, reset %0b): %s",
                  cycle_count,
                  model.state.name(),
                  model.cycle_in_switch,
                  !rst_n,
                  msg
                  ));
  endtask

  // Its own compare: the error line also names the model state at the failure.
  task automatic check_equal(input string what, input logic [31:0] got, input logic [31:0] want);
    results.checks++;
    if (got !== want) report_error($sformatf("%s: expected 0x%0h, got 0x%0h", what, want, got));
  endtask

  // Every output against the model. The drain counter counts drain cycles
  // 1-4 as 0-3 and is 0 outside DRAIN.
  task automatic check_outputs();
    check_equal("ack_o", 32'(ack), 32'(model.ack()));
    check_equal("fetch_stop_o", 32'(fetch_stop), 32'(model.fetch_stop()));
    check_equal("load_o", 32'(load), 32'(model.load()));
    check_equal("clear_o", 32'(clear), 32'(model.clear_out()));
    check_equal("pending_o", 32'(pending), 32'(model.pending()));
    check_equal("started_o", 32'(started), 32'(model.started));
    check_equal("load_pc_o", 32'(load_pc), 32'(model.entry_pc));
    check_equal("load_bank_o", 32'(load_bank), 32'(model.bank));
    check_equal("pending_bank_o", 32'(pending_bank), 32'(model.bank));
    check_equal("status_o.state", 32'(status.state), 32'(model.state));
    check_equal("status_o.bank", 32'(status.bank), 32'(model.bank));
    check_equal("status_o.entry_pc", 32'(status.entry_pc), 32'(model.entry_pc));
    check_equal("status_o.clear", 32'(status.clear), 32'(model.clear));
    check_equal("status_o.started", 32'(status.started), 32'(model.started));
    check_equal("status_o.released", 32'(status.released), 32'(model.released));
    if (model.state == ec_pkg::SW_DRAIN) begin
      check_equal("status_o.drain_count", 32'(status.drain_count), 32'(model.cycle_in_switch - 1));
    end else begin
      check_equal("status_o.drain_count outside DRAIN", 32'(status.drain_count), 32'd0);
    end
  endtask

  task automatic assert_reset();
    cov_reset_total++;
    cov_reset_in_state[model.state]++;
    rst_n = 1'b0;
    #1;
    model.reset();
    in_reset = 1'b1;
    reset_hold = $urandom_range(1, 3);
    reset_seen = 1'b1;
    waiting_ack = 1'b0;
    if (checking) check_outputs();
  endtask

  // One clock cycle, entered and left at a falling edge: check, drive the
  // request, maybe reset between edges, let the rising edge step the model.
  task automatic tick(input bit valid, input bit bank, input bit [5:0] entry_pc, input bit clr);
    bit want_reset, before_edge, was_idle;
    if (checking) check_outputs();
    if (checking && waiting_ack && ack) begin
      if (cycle_count - cycle0 > worst_latency) worst_latency = cycle_count - cycle0;
      if (cycle_count - cycle0 != ec_switch_model_pkg::ACK_CYCLE) begin
        report_error($sformatf(
                     "ack after %0d cycles from cycle 0, specification gives %0d",
                     cycle_count - cycle0,
                     ec_switch_model_pkg::ACK_CYCLE
                     ));
      end
      n_acked++;
      waiting_ack = 1'b0;
    end
    if (checking && waiting_ack && cycle_count - cycle0 > ec_switch_model_pkg::ACK_CYCLE) begin
      report_error("no ack by cycle 6");
      waiting_ack = 1'b0;
    end
    cfg_req.valid = valid;
    cfg_req.bank = bank;
    cfg_req.entry_pc = entry_pc;
    cfg_req.clear = clr;

    want_reset = 1'b0;
    // Reset is released between edges, and only after at least one rising
    // edge saw it asserted, as the block's reset synchronizer guarantees.
    if (in_reset) begin
      if (reset_hold == 0) begin
        #2 rst_n = 1'b1;
        in_reset = 1'b0;
      end
    end else if (checking) begin
      want_reset = ($urandom_range(999) < reset_per_mille) ||
          (reset_at_episode_cycle >= 0 && int'(episode_cycle) == reset_at_episode_cycle);
    end
    before_edge = 1'($urandom);
    if (want_reset && before_edge) begin
      cov_reset_before_edge++;
      repeat ($urandom_range(1, 3)) #1;
      assert_reset();
    end

    @(posedge clk);
    if (in_reset && reset_hold > 0) reset_hold--;
    if (rst_n) begin
      was_idle = (model.state == ec_pkg::SW_IDLE);
      model.step(valid, bank, entry_pc, clr);
      if (was_idle && model.state == ec_pkg::SW_DRAIN) begin
        cycle0 = cycle_count;
        waiting_ack = 1'b1;
        if (!model.started) cov_first_start++;
        if (clr) cov_with_clear++;
        else cov_without_clear++;
      end
    end
    cycle_count++;
    if (want_reset && !before_edge) begin
      cov_reset_after_edge++;
      repeat ($urandom_range(1, 3)) #1;
      assert_reset();
    end
    @(negedge clk);
  endtask

  task automatic idle_tick();
    tick(1'b0, 1'($urandom), 6'($urandom), 1'($urandom));
  endtask

  task automatic run_episode(input episode_e kind, input int unsigned gap);
    bit bank, clr, change_fields;
    bit [5:0] entry_pc;
    bit valid;
    int unsigned hold_after_ack, early_length, ack_cycles;

    reset_seen = 1'b0;
    reset_at_episode_cycle = -1;
    episode_cycle = 0;
    repeat (gap) idle_tick();
    while (in_reset || model.state != ec_pkg::SW_IDLE) idle_tick();
    reset_seen = 1'b0;
    if ($urandom_range(99) < 12) reset_at_episode_cycle = $urandom_range(0, 9);

    bank = 1'($urandom);
    entry_pc = 6'($urandom);
    clr = 1'($urandom);
    change_fields = ($urandom_range(99) < 40);
    hold_after_ack = (kind == EP_LONG) ? $urandom_range(10, 40) : $urandom_range(1, 4);
    early_length = $urandom_range(1, 6);
    ack_cycles = 0;
    cov_episode[kind]++;
    if (change_fields) cov_field_change++;

    while (!reset_seen) begin
      if (model.ack()) ack_cycles++;
      if (kind == EP_EARLY) valid = (episode_cycle < early_length);
      else valid = !(model.ack() && ack_cycles >= hold_after_ack);
      // Fields after cycle 0 are ignored by the controller.
      if (change_fields && episode_cycle > 0) begin
        tick(valid, 1'($urandom), 6'($urandom), 1'($urandom));
      end else begin
        tick(valid, bank, entry_pc, clr);
      end
      episode_cycle++;
      if (!reset_seen && model.state == ec_pkg::SW_IDLE) break;
      if (episode_cycle > EPISODE_LIMIT) begin
        report_error("switch episode never returned to IDLE");
        break;
      end
    end
    reset_at_episode_cycle = -1;
    if (!reset_seen && kind == EP_EARLY && ack_cycles == 1) cov_ack_one_cycle++;
  endtask

  // The outputs in cycle cyc of a re-request episode, written out from the
  // switch table independently of the model class: the first request loads
  // in cycle 5 and is acknowledged in cycle 6 alone; the controller is idle
  // from cycle 7 and the second request is captured in the first idle cycle
  // that samples valid high (second_cycle0), then runs its own timeline.
  task automatic check_rerequest_cycle(input int unsigned cyc, input bit [5:1] early_valid,
                                       input int unsigned second_cycle0,
                                       input int unsigned last_ack, input bit started_before,
                                       input req_fields_t first, input req_fields_t second);
    bit want_ack, want_pending, want_load, want_released, check_fields;
    req_fields_t want;
    want_ack = 1'b0;
    want_pending = 1'b0;
    want_load = 1'b0;
    want_released = 1'b0;
    check_fields = (cyc > 0);
    want = first;
    if (cyc >= 1 && cyc <= 5) begin
      want_pending = 1'b1;
      want_load = (cyc == 5);
      for (int unsigned prior = 1; prior < cyc; prior++) begin
        if (!early_valid[prior]) want_released = 1'b1;
      end
    end else if (cyc == 6) begin
      want_ack = 1'b1;
      want_released = 1'b1;
    end else if (cyc > 6 && cyc <= second_cycle0) begin
      want_released = 1'b1;
    end else if (cyc > second_cycle0) begin
      want = second;
      want_pending = (cyc <= second_cycle0 + 5);
      want_load = (cyc == second_cycle0 + 5);
      want_ack = (cyc >= second_cycle0 + 6) && (cyc <= last_ack);
    end
    check_equal($sformatf("re-request cycle %0d ack_o", cyc), 32'(ack), 32'(want_ack));
    check_equal($sformatf("re-request cycle %0d pending_o", cyc), 32'(pending), 32'(want_pending));
    check_equal($sformatf("re-request cycle %0d load_o", cyc), 32'(load), 32'(want_load));
    check_equal($sformatf("re-request cycle %0d started_o", cyc), 32'(started),
                32'(started_before || cyc >= 6));
    check_equal($sformatf("re-request cycle %0d fetch_stop_o", cyc), 32'(fetch_stop),
                32'(!(started_before || cyc >= 6) || want_pending));
    if (check_fields) begin
      check_equal($sformatf("re-request cycle %0d status_o.released", cyc), 32'(status.released),
                  32'(want_released));
      check_equal($sformatf("re-request cycle %0d load_pc_o", cyc), 32'(load_pc),
                  32'(want.entry_pc));
      check_equal($sformatf("re-request cycle %0d load_bank_o", cyc), 32'(load_bank),
                  32'(want.bank));
      check_equal($sformatf("re-request cycle %0d clear_o", cyc), 32'(clear),
                  32'(want_load && want.clear));
    end
  endtask

  // Valid high in cycle 0, early_valid[c] in cycles 1-5 (at least one low),
  // then low until rise_cycle and high from it with the second request's
  // fields, held until the second ack has been seen for a few cycles.
  task automatic run_rerequest_episode(input bit [5:1] early_valid, input int unsigned rise_cycle,
                                       input int unsigned gap, input bit directed);
    req_fields_t first, second, drive;
    int unsigned second_cycle0, last_ack, hold_after_ack;
    bit [2:0] fall_cycle;  // first cycle of 1-5 with valid low
    int unsigned first_ack_cycles, second_ack_cycles, falls;
    bit started_before, change_fields, valid;

    reset_seen = 1'b0;
    reset_at_episode_cycle = -1;
    episode_cycle = 0;
    repeat (gap) idle_tick();
    while (in_reset || model.state != ec_pkg::SW_IDLE) idle_tick();
    reset_seen = 1'b0;

    first.bank = 1'($urandom);
    first.entry_pc = 6'($urandom);
    first.clear = 1'($urandom);
    second.bank = !first.bank;
    second.entry_pc = first.entry_pc ^ 6'($urandom_range(1, 63));
    second.clear = !first.clear;
    change_fields = ($urandom_range(99) < 40);
    hold_after_ack = $urandom_range(1, 4);
    second_cycle0 = (rise_cycle > ec_switch_model_pkg::ACK_CYCLE + 1) ? rise_cycle :
        ec_switch_model_pkg::ACK_CYCLE + 1;
    // Valid is low in last_ack, so ack is high from cycle 6 of the second
    // request up to and including last_ack.
    last_ack = second_cycle0 + ec_switch_model_pkg::ACK_CYCLE + hold_after_ack;
    started_before = model.started;
    first_ack_cycles = 0;
    second_ack_cycles = 0;
    cov_episode[EP_REREQ]++;

    for (int unsigned cyc = 0; cyc <= last_ack + 1 && !reset_seen; cyc++) begin
      episode_cycle = cyc;
      check_rerequest_cycle(cyc, early_valid, second_cycle0, last_ack, started_before, first,
                            second);
      if (ack && cyc <= second_cycle0) first_ack_cycles++;
      if (ack && cyc > second_cycle0) second_ack_cycles++;
      if (cyc == 0) valid = 1'b1;
      else if (cyc <= ec_switch_model_pkg::LOAD_CYCLE) valid = early_valid[cyc];
      else valid = (cyc >= rise_cycle) && (cyc < last_ack);
      // The host holds the second request's fields from its rise until it
      // is captured; everything else is ignored by the controller.
      if (cyc == 0) begin
        drive = first;
      end else if (cyc >= rise_cycle && cyc <= second_cycle0) begin
        drive = second;
      end else if (change_fields) begin
        drive.bank = 1'($urandom);
        drive.entry_pc = 6'($urandom);
        drive.clear = 1'($urandom);
      end else begin
        drive = (cyc < rise_cycle) ? first : second;
      end
      tick(valid, drive.bank, drive.entry_pc, drive.clear);
    end
    if (reset_seen) return;

    check_equal("re-request: ack cycles of the released request", first_ack_cycles, 1);
    check_equal("re-request: ack cycles of the new request", second_ack_cycles, hold_after_ack + 1);
    fall_cycle = 0;
    falls = 0;
    for (int unsigned cyc = ec_switch_model_pkg::LOAD_CYCLE; cyc >= 1; cyc--) begin
      if (!early_valid[cyc]) fall_cycle = 3'(cyc);
      if (!early_valid[cyc] && (cyc == 1 || early_valid[cyc-1])) falls++;
    end
    if (directed) cov_rereq_cell[fall_cycle][rise_cycle]++;
    else cov_rereq_random++;
    if (falls > 1) cov_rereq_bounce++;
    if (rise_cycle <= ec_switch_model_pkg::ACK_CYCLE) cov_rereq_valid_in_ack++;
    else cov_rereq_valid_after_ack++;
    if (change_fields) cov_rereq_field_change++;
    if (second.clear) cov_rereq_second_clear++;
  endtask

  // Every fall cycle 1-5 with every later rise cycle up to REREQ_LAST_RISE,
  // free of random resets so that each cell runs to the end.
  task automatic run_rerequest_sweep();
    int unsigned saved_reset_per_mille;
    bit [5:1] early_valid;
    saved_reset_per_mille = reset_per_mille;
    reset_per_mille = 0;
    for (int unsigned fall = 1; fall <= ec_switch_model_pkg::LOAD_CYCLE; fall++) begin
      for (int unsigned rise = fall + 1; rise <= REREQ_LAST_RISE; rise++) begin
        for (int unsigned bit_cycle = 1; bit_cycle <= 5; bit_cycle++) begin
          early_valid[bit_cycle] = (bit_cycle < fall) || (bit_cycle >= rise);
        end
        run_rerequest_episode(early_valid, rise, $urandom_range(0, 3), 1'b1);
      end
    end
    reset_per_mille = saved_reset_per_mille;
  endtask

  // A random valid pattern in cycles 1-5 with at least one low cycle, then
  // a rise in cycle 6 to REREQ_RANDOM_LAST_RISE.
  task automatic run_random_rerequest(input int unsigned gap);
    bit [5:1] early_valid;
    early_valid = 5'($urandom);
    early_valid[$urandom_range(1, 5)] = 1'b0;
    run_rerequest_episode(early_valid, $urandom_range(
                          ec_switch_model_pkg::ACK_CYCLE, REREQ_RANDOM_LAST_RISE), gap, 1'b0);
  endtask

  initial begin
    int unsigned seed, switches, gap, roll, rereq_percent, missing_cells;
    episode_e kind;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("switches=%d", switches)) switches = 400;
    if (!$value$plusargs("reset_per_mille=%d", reset_per_mille)) reset_per_mille = 4;
    if (!$value$plusargs("rereq_percent=%d", rereq_percent)) rereq_percent = 10;
    void'($urandom(seed));
    process::self().srandom(seed);
    watchdog_limit = switches * 400 + 5000;

    model = new();
    checking = 1'b0;
    in_reset = 1'b0;
    reset_at_episode_cycle = -1;
    episode_cycle = 0;
    waiting_ack = 1'b0;
    worst_latency = 0;
    n_acked = 0;

    // Random initial state, then reset asserted asynchronously before the
    // first clock edge: the outputs must reach their reset values at once.
    rst_n = 1'b1;
    cfg_req = ec_pkg::cfg_req_t'($urandom);
    checking = 1'b1;
    #2;
    assert_reset();
    @(negedge clk);

    run_rerequest_sweep();

    while (n_acked < switches) begin
      roll = $urandom_range(99);
      if (roll < 55) kind = EP_NORMAL;
      else if (roll < 85) kind = EP_EARLY;
      else kind = EP_LONG;
      if ($urandom_range(99) < rereq_percent) kind = EP_REREQ;
      roll = $urandom_range(99);
      if (roll < 20) begin
        gap = 0;
        cov_reassert++;
      end else if (roll < 60) begin
        gap = $urandom_range(1, 5);
      end else if (roll < 92) begin
        gap = $urandom_range(6, 30);
      end else begin
        gap = $urandom_range(100, 300);
        cov_long_gap++;
      end
      if (kind == EP_REREQ) run_random_rerequest(gap);
      else run_episode(kind, gap);
    end
    repeat (3) idle_tick();

    $display("COVER episodes: normal %0d, early release %0d (ack one cycle %0d), long hold %0d",
             cov_episode[EP_NORMAL], cov_episode[EP_EARLY], cov_ack_one_cycle,
             cov_episode[EP_LONG]);
    $display(
        "COVER re-request right after ack %0d, field changes while pending %0d, long idle gaps %0d",
        cov_reassert, cov_field_change, cov_long_gap);
    $display("COVER switches with clear %0d, without clear %0d, first start after reset %0d",
             cov_with_clear, cov_without_clear, cov_first_start);
    $display(
        "COVER resets %0d (before edge %0d, after edge %0d): IDLE %0d, DRAIN %0d, LOAD %0d, ACK %0d",
        cov_reset_total, cov_reset_before_edge, cov_reset_after_edge,
        cov_reset_in_state[ec_pkg::SW_IDLE], cov_reset_in_state[ec_pkg::SW_DRAIN],
        cov_reset_in_state[ec_pkg::SW_LOAD], cov_reset_in_state[ec_pkg::SW_ACK]);
    missing_cells = 0;
    for (int unsigned fall = 1; fall <= ec_switch_model_pkg::LOAD_CYCLE; fall++) begin
      string row;
      row = "";
      for (int unsigned rise = fall + 1; rise <= REREQ_LAST_RISE; rise++) begin
        row = {row, $sformatf(" r%0d:%0d", rise, cov_rereq_cell[fall][rise])};
        if (cov_rereq_cell[fall][rise] == 0) missing_cells++;
      end
      $display("COVER re-request after valid fell in cycle %0d, rise cycle:count%s", fall, row);
    end
    $display(
        "COVER re-request episodes %0d (random %0d): valid high in the ack cycle %0d, after it %0d",
        cov_episode[EP_REREQ], cov_rereq_random, cov_rereq_valid_in_ack, cov_rereq_valid_after_ack);
    $display("COVER re-request several falls %0d, field changes %0d, second request with clear %0d",
             cov_rereq_bounce, cov_rereq_field_change, cov_rereq_second_clear);
    if (missing_cells != 0) report_error("cover: a directed re-request cell did not complete");
    if (cov_rereq_valid_in_ack == 0 || cov_rereq_valid_after_ack == 0 ||
        cov_rereq_field_change == 0 || cov_rereq_second_clear == 0)
      report_error("cover: a re-request cover point was never reached");
    if (cov_episode[EP_NORMAL] == 0 || cov_ack_one_cycle == 0 || cov_episode[EP_LONG] == 0 ||
        cov_reassert == 0 || cov_field_change == 0 || cov_long_gap == 0 || cov_with_clear == 0 ||
        cov_without_clear == 0 || cov_first_start < 2)
      report_error("cover: a handshake cover point was never reached");
    for (int s = 0; s < 4; s++) begin
      if (cov_reset_in_state[s] == 0) report_error($sformatf("cover: no reset in state %0d", s));
    end
    $display(
        "TARGET ec_switch_ctrl cfg_ack_o latency: worst %0d cycles over %0d switches (make test)",
        worst_latency, n_acked);
    if (n_acked == 0) report_error("no switch was acknowledged, so no latency was checked");
    results.finish($sformatf(" over %0d cycles, seed %0d", cycle_count, seed));
  end

endmodule
