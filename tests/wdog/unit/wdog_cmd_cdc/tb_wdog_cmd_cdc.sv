// Unit bench of wdog_cmd_cdc, the command channel: random commands under
// clock ratios from 1:20 to 20:1, drifting phase, writes while busy, done_i
// fed back after 2 to 6 bus clocks, each reset alone and both together,
// against a flop-level model of the handshake compared on every edge; the
// capture latency is measured from valid_o against the specified range.
module tb_wdog_cmd_cdc;

  // Capture: 3 watchdog edges after the write's bus edge in simulation,
  // 4 with a late synchronizer (Architecture, Command channel, Latency).
  localparam int unsigned CAPTURE_MIN = 3;
  localparam int unsigned CAPTURE_MAX = 4;
  localparam int unsigned PHASE_BINS = 16;
  // Bus cycles without progress that end a run as stuck (a command or a
  // take needs well under 200 at the slowest ratio, a reset included).
  localparam int unsigned STALL_CYCLES = 20000;

  typedef wdog_pkg::cmd_t cmd_t;

  wdog_tb_clk_if clks ();

  logic wr;
  cmd_t cmd_in;
  logic done_in;
  logic busy;
  logic valid;
  cmd_t cmd_out;
  logic done_out;

  wdog_cmd_cdc dut (
      .clk_i     (clks.bus_clk),
      .rst_ni    (clks.bus_rst_n),
      .wr_i      (wr),
      .cmd_i     (cmd_in),
      .done_i    (done_in),
      .busy_o    (busy),
      .wdg_clk_i (clks.wd_clk),
      .wdg_rst_ni(clks.wd_rst_n),
      .valid_o   (valid),
      .cmd_o     (cmd_out),
      .done_o    (done_out)
  );

  // From random initial state: both resets fall just after time 0 (a
  // falling edge the asynchronous resets see).
  initial begin
    clks.bus_rst_n = 1'b1;
    clks.wd_rst_n  = 1'b1;
    $assertoff(0, dut);
    #2;
    clks.bus_rst_n = 1'b0;
    clks.wd_rst_n  = 1'b0;
  end

  // -------------------------------------------------------------------------
  // Model: the handshake's flops, stepped at the edges of their own clock;
  // the two clocks never share an instant, so each side reads the other's
  // state as it stands.
  // -------------------------------------------------------------------------
  // Bus side.
  cmd_t m_cmd_q;
  bit m_cmd_known;  // cmd_q holds a command the bench sent (not a reset value)
  bit m_req_q;
  // Watchdog side.
  bit m_sync0;
  bit m_sync1;
  bit m_seen_q;
  bit m_valid_q;
  cmd_t m_cap_q;
  bit m_cap_known;
  bit m_done_q;

  // Commands sent and not yet captured: the design must capture them in
  // order. Tracked only while no reset's aftermath is in flight: a reset
  // of one side alone may drop or repeat a toggle (the model still predicts
  // every flop); tracking restarts once the handshake is at rest.
  cmd_t expected[$];
  bit tracking;

  function automatic bit at_rest();
    return m_req_q == done_in && m_sync0 == m_req_q && m_sync1 == m_req_q &&
        m_seen_q == m_req_q && !m_valid_q && m_done_q == m_req_q;
  endfunction

  cmn_tb_pkg::cmn_tb_report report = new("wdog_cmd_cdc");
  wdog_tb_ledger_pkg::latency_ledger capture = new(
      "command capture", report, CAPTURE_MIN, CAPTURE_MAX
  );
  wdog_tb_clk_pkg::wdog_clk_ctrl ctrl;

  longint unsigned sent;
  longint unsigned captured;
  longint unsigned ignored_writes;
  longint unsigned spurious;
  longint unsigned bus_compares;
  longint unsigned wd_compares;
  longint unsigned phase_hits[PHASE_BINS];
  time pending_launch;
  bit launch_waiting;
  bit dut_assertions_on;
  bit started;
  // A reset of one side alone (never seen inside wdog, where the power-on
  // reset clears both sides at once) may repeat or drop a toggle, which
  // the design's one-command-one-cycle assertions do not allow for: they
  // are off from such a reset until the handshake is at rest again.
  bit alone_aftermath;

  function automatic bit model_busy();
    return m_req_q != done_in;
  endfunction

  always @(negedge clks.bus_rst_n) begin
    m_req_q = 1'b0;
    m_cmd_known = 1'b0;
    expected.delete();
    capture.flush();
    tracking = 1'b0;
    launch_waiting = 1'b0;
  end

  always @(negedge clks.wd_rst_n) begin
    m_sync0 = 1'b0;
    m_sync1 = 1'b0;
    m_seen_q = 1'b0;
    m_valid_q = 1'b0;
    m_cap_known = 1'b0;
    m_done_q = 1'b0;
    expected.delete();
    capture.flush();
    tracking = 1'b0;
  end

  always @(posedge clks.bus_clk) begin
    if (clks.bus_rst_n) begin
      if (!tracking && clks.wd_rst_n && at_rest()) begin
        tracking = 1'b1;
        if (dut_assertions_on && alone_aftermath) $asserton(0, dut);
        alone_aftermath = 1'b0;
      end
      if (wr && !model_busy()) begin
        m_cmd_q = cmd_in;
        m_cmd_known = 1'b1;
        m_req_q = !m_req_q;
        if (tracking) begin
          expected.push_back(cmd_in);
          capture.launch(clks.wd_edges);
        end
        sent++;
        pending_launch = $time;
        launch_waiting = 1'b1;
      end else if (wr) begin
        ignored_writes++;
      end
    end
  end

  always @(posedge clks.wd_clk) begin
    if (clks.wd_rst_n) begin
      bit arrive;
      // Phase of the write against the first watchdog edge after it.
      if (launch_waiting) begin
        int unsigned bin;
        bin = int'(($time - pending_launch) * PHASE_BINS / (2 * clks.wd_half));
        if (bin >= PHASE_BINS) bin = PHASE_BINS - 1;
        phase_hits[bin]++;
        launch_waiting = 1'b0;
      end
      arrive = m_sync1 != m_seen_q;
      m_done_q = m_done_q ^ m_valid_q;
      m_seen_q = m_sync1;
      m_sync1 = m_sync0;
      m_sync0 = m_req_q;
      m_valid_q = arrive;
      if (arrive) begin
        m_cap_q = m_cmd_q;
        m_cap_known = m_cmd_known;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Checks, 3 units after each edge (no other event is that close).
  // -------------------------------------------------------------------------
  always @(posedge clks.bus_clk) begin
    #3;
    if (started) begin
      bus_compares++;
      if (busy !== model_busy())
        report.check_equal($sformatf("bus edge %0d busy_o", clks.bus_edges), 64'(busy),
                           64'(model_busy()));
      else report.checks++;
    end
  end

  always @(posedge clks.wd_clk) begin
    #3;
    if (started) begin
      wd_compares++;
      if (valid !== m_valid_q || done_out !== m_done_q)
        report.error($sformatf(
                     "watchdog edge %0d: valid_o %0b done_o %0b, the model has %0b %0b",
                     clks.wd_edges,
                     valid,
                     done_out,
                     m_valid_q,
                     m_done_q
                     ));
      report.checks += 2;
      if (valid === 1'b1) begin
        // The design captured a command at this edge: the model's capture
        // whenever its payload is known, and the oldest tracked command.
        if (m_valid_q && m_cap_known)
          report.check_equal($sformatf("watchdog edge %0d cmd_o", clks.wd_edges), 64'(cmd_out),
                             64'(m_cap_q));
        if (expected.size() > 0) begin
          cmd_t want;
          want = expected.pop_front();
          report.check_equal($sformatf("watchdog edge %0d cmd_o, oldest command sent", clks.wd_edges
                             ), 64'(cmd_out), 64'(want));
          capture.arrive(clks.wd_edges, $sformatf("(watchdog edge %0d)", clks.wd_edges));
          captured++;
        end else begin
          report.check(!tracking, $sformatf(
                       "watchdog edge %0d: a capture with no command sent", clks.wd_edges));
          spurious++;
        end
      end
      if (tracking)
        capture.check_overdue(clks.wd_edges, $sformatf("(watchdog edge %0d)", clks.wd_edges));
    end
  end

  // -------------------------------------------------------------------------
  // Stimulus on the bus side, 1 unit after each bus edge: a write (mostly
  // when not busy), the command, and done_o returned through the delay.
  // -------------------------------------------------------------------------
  // The delay changes only while the pipe holds one value, so that done_i
  // never steps back to an older done_o.
  int unsigned done_delay;
  int unsigned done_delay_next;
  bit done_pipe[8];
  int unsigned write_rate;
  int unsigned busy_write_rate;

  always @(posedge clks.bus_clk) begin
    #1;
    begin
      bit uniform;
      uniform = 1'b1;
      for (int idx = 7; idx > 0; idx--) done_pipe[idx] = done_pipe[idx-1];
      done_pipe[0] = done_out;
      foreach (done_pipe[idx]) if (done_pipe[idx] != done_pipe[0]) uniform = 1'b0;
      if (uniform) done_delay = done_delay_next;
    end
    done_in = done_pipe[done_delay-1];
    cmd_in  = cmd_t'($urandom());
    if (model_busy()) wr = $urandom_range(0, 99) < busy_write_rate;
    else wr = $urandom_range(0, 99) < write_rate;
  end

  // -------------------------------------------------------------------------
  // The run: segments of random ratio, jitter, done delay and write rate;
  // resets alone and together at random points.
  // -------------------------------------------------------------------------
  longint unsigned segment_resets[3];

  initial begin
    int unsigned seed;
    int unsigned num_segments;
    int unsigned segment_cmds;
    int unsigned reset_rate;
    int unsigned bins_hit;
    longint unsigned seg_start;
    int unsigned idle_cycles;
    bit sweep;
    ctrl = new(clks);
    // Reference watchdog: 40,000 reference cycles (4 ms) unless +watchdog=.
    if (!$value$plusargs("watchdog=%d", clks.ref_limit)) clks.ref_limit = 40000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("segments=%d", num_segments)) num_segments = 20;
    if (!$value$plusargs("segment_cmds=%d", segment_cmds)) segment_cmds = 200;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 1;
    // +ratio_min= +ratio_max= in hundredths (default 1:20 to 20:1).
    begin
      int unsigned hundredths;
      if ($value$plusargs("ratio_min=%d", hundredths)) ctrl.ratio_min = real'(hundredths) / 100.0;
      else ctrl.ratio_min = 0.05;
      if ($value$plusargs("ratio_max=%d", hundredths)) ctrl.ratio_max = real'(hundredths) / 100.0;
      else ctrl.ratio_max = 20.0;
    end
    // +sweep: no jitter, so the phase walks through every relation.
    sweep = $test$plusargs("sweep");
    void'($urandom(seed));
    dut_assertions_on = !$test$plusargs("dut_assertions_off");
    sent = 0;
    captured = 0;
    ignored_writes = 0;
    spurious = 0;
    bus_compares = 0;
    wd_compares = 0;
    foreach (phase_hits[bin]) phase_hits[bin] = 0;
    foreach (done_pipe[idx]) done_pipe[idx] = 1'b0;
    foreach (segment_resets[kind]) segment_resets[kind] = 0;
    done_delay = 2;
    done_delay_next = 2;
    write_rate = 30;
    busy_write_rate = 5;
    wr = 1'b0;
    cmd_in = '0;
    done_in = 1'b0;
    started = 1'b0;
    tracking = 1'b0;
    alone_aftermath = 1'b0;
    launch_waiting = 1'b0;
    ctrl.set_ratio(8.0, 0);
    #10;
    // Both sides out of reset, then checks from the first edges after it.
    fork
      begin
        repeat (3) @(posedge clks.bus_clk);
        wdog_tb_clk_pkg::to_grid(2);
        clks.bus_rst_n = 1'b1;
      end
      begin
        repeat (3) @(posedge clks.wd_clk);
        wdog_tb_clk_pkg::to_grid(6);
        clks.wd_rst_n = 1'b1;
      end
    join
    if (dut_assertions_on) $asserton(0, dut);
    started = 1'b1;
    for (int seg = 0; seg < int'(num_segments); seg++) begin
      if (sweep) ctrl.random_ratio_log(0);
      else ctrl.random_ratio_log(50);
      done_delay_next = $urandom_range(2, 6);
      write_rate = $urandom_range(5, 100);
      busy_write_rate = $urandom_range(0, 20);
      seg_start = sent;
      idle_cycles = 0;
      while (sent - seg_start < longint'(segment_cmds)) begin
        longint unsigned count_before;
        count_before = sent;
        @(posedge clks.bus_clk);
        // A stalled handshake ends the run (a hang must not pass or time out).
        idle_cycles = (sent == count_before) ? idle_cycles + 1 : 0;
        if (idle_cycles > STALL_CYCLES) begin
          report.error($sformatf(
                       "no command accepted for %0d bus cycles (busy_o stuck)", STALL_CYCLES));
          report.finish();
        end
        if ($urandom_range(0, 9999) < reset_rate) begin
          int unsigned kind;
          kind = $urandom_range(0, 2);
          segment_resets[kind]++;
          if (kind < 2) begin
            alone_aftermath = 1'b1;
            $assertoff(0, dut);
          end
          case (kind)
            0: ctrl.bus_reset($urandom_range(1, 4));
            1: ctrl.wd_reset($urandom_range(1, 4));
            default: ctrl.both_reset($urandom_range(1, 4));
          endcase
        end
      end
    end
    // No more writes; let the last command land.
    write_rate = 0;
    busy_write_rate = 0;
    repeat (12) @(posedge clks.wd_clk);
    bins_hit = 0;
    foreach (phase_hits[bin]) if (phase_hits[bin] > 0) bins_hit++;
    report.check(expected.size() == 0, $sformatf(
                 "%0d commands sent and never captured", expected.size()));
    report.target($sformatf(
                  "wdog_cmd_cdc capture latency in watchdog clocks: %s allowed %0d to %0d (make test, bench wdog_cmd_cdc)",
                  capture.summary(),
                  CAPTURE_MIN,
                  CAPTURE_MAX
                  ));
    report.finish($sformatf(
                  {
                    ", %0d commands sent, %0d captured in order, %0d writes while busy ignored,",
                    " %0d captures in a reset's aftermath, resets bus/watchdog/both %0d/%0d/%0d,",
                    " write phase bins hit %0d of %0d, %0d bus and %0d watchdog edges compared"
                  },
                  sent,
                  captured,
                  ignored_writes,
                  spurious,
                  segment_resets[0],
                  segment_resets[1],
                  segment_resets[2],
                  bins_hit,
                  PHASE_BINS,
                  bus_compares,
                  wd_compares
                  ),
                  captured > 0 && bins_hit == PHASE_BINS && capture.arrived > 0 &&
                      (reset_rate == 0 || (segment_resets[0] > 0 && segment_resets[1] > 0 &&
                                           segment_resets[2] > 0)));
  end

endmodule
