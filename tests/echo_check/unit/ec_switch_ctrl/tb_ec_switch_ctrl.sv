// Unit bench of ec_switch_ctrl: random four-phase handshakes, early
// release, field changes while pending, immediate re-requests, long idle
// gaps and asynchronous resets, every output checked every cycle against a
// model of the switch timeline, and the acknowledge latency measured.
module tb_ec_switch_ctrl;

  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned EPISODE_LIMIT = 400;

  typedef enum int unsigned {
    EP_NORMAL = 0,  // valid held until ack, dropped one to four ack cycles later
    EP_EARLY  = 1,  // valid dropped before ack: ack for exactly one cycle
    EP_LONG   = 2   // valid held long after ack
  } episode_e;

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ec_switch_model_pkg::switch_model model;

  int unsigned cycle_count;  // index of the current cycle (rising edges so far)
  int unsigned watchdog_limit;
  int unsigned n_checks;
  int unsigned n_errors;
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
  int unsigned cov_episode[3];
  int unsigned cov_ack_one_cycle, cov_reassert, cov_field_change, cov_long_gap;
  int unsigned cov_first_start, cov_with_clear, cov_without_clear, cov_reset_total;
  int unsigned cov_reset_in_state[4];
  int unsigned cov_reset_before_edge, cov_reset_after_edge;

  always @(posedge clk) begin
    if (cycle_count > watchdog_limit) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycle_count);
      $fatal(1, "watchdog");
    end
  end

  task automatic report_error(input string msg);
    n_errors++;
    $display("ERROR cycle %0d (model %s, switch cycle %0d, reset %0b): %s", cycle_count,
             model.state.name(), model.cycle_in_switch, !rst_n, msg);
    if (n_errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "too many errors");
    end
  endtask

  task automatic check_equal(input string what, input logic [31:0] got, input logic [31:0] want);
    n_checks++;
    if (got !== want) report_error($sformatf("%s: expected 0x%0h, got 0x%0h", what, want, got));
  endtask

  // Every output against the model. The drain counter is fixed by the
  // specification only in the drain cycles (0-3 for cycles 1-4).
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
    if (model.state == ec_pkg::SW_DRAIN) begin
      check_equal("status_o.drain_count", 32'(status.drain_count), 32'(model.cycle_in_switch - 1));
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

  initial begin
    int unsigned seed, switches, gap, roll;
    episode_e kind;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("switches=%d", switches)) switches = 400;
    if (!$value$plusargs("reset_per_mille=%d", reset_per_mille)) reset_per_mille = 4;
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

    while (n_acked < switches) begin
      roll = $urandom_range(99);
      if (roll < 55) kind = EP_NORMAL;
      else if (roll < 85) kind = EP_EARLY;
      else kind = EP_LONG;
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
      run_episode(kind, gap);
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
    $display("CHECKS %0d over %0d cycles", n_checks, cycle_count);
    if (n_checks == 0 || n_acked == 0) report_error("no check was made");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "test failed");
    end
  end

endmodule
