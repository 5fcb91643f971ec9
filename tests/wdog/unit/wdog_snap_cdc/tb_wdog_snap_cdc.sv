// Unit bench of wdog_snap_cdc, the snapshot channel: a new snapshot word
// every watchdog cycle under clock ratios from 1:20 to 20:1, drifting phase,
// each reset alone and both together, against a flop-level model compared
// on every edge; every mirror load is one whole taken word, in order; load
// and retake latencies measured from new_o and take_o against the spec.
module tb_wdog_snap_cdc;

  // Mirror load 3 bus edges after the take edge (4 with a late
  // synchronizer); next take 3 watchdog edges after the bus edge that
  // toggles the acknowledge (Architecture, Snapshot channel, Latency).
  localparam int unsigned LOAD_MIN = 3;
  localparam int unsigned LOAD_MAX = 4;
  localparam int unsigned RETAKE_MIN = 3;
  localparam int unsigned RETAKE_MAX = 4;
  localparam int unsigned PHASE_BINS = 16;
  // Bus cycles without progress that end a run as stuck (a command or a
  // take needs well under 200 at the slowest ratio, a reset included).
  localparam int unsigned STALL_CYCLES = 20000;

  typedef wdog_pkg::snap_t snap_t;

  wdog_tb_clk_if clks ();

  snap_t data_in;
  logic  take;
  snap_t data_out;
  logic  new_out;
  logic  valid_out;

  wdog_snap_cdc dut (
      .wdg_clk_i (clks.wd_clk),
      .wdg_rst_ni(clks.wd_rst_n),
      .data_i    (data_in),
      .take_o    (take),
      .clk_i     (clks.bus_clk),
      .rst_ni    (clks.bus_rst_n),
      .data_o    (data_out),
      .new_o     (new_out),
      .valid_o   (valid_out)
  );

  // From random initial state: both resets fall just after time 0.
  initial begin
    clks.bus_rst_n = 1'b1;
    clks.wd_rst_n  = 1'b1;
    $assertoff(0, dut);
    #2;
    clks.bus_rst_n = 1'b0;
    clks.wd_rst_n  = 1'b0;
  end

  // -------------------------------------------------------------------------
  // Model: the handshake's flops, each side stepped at its own edges.
  // -------------------------------------------------------------------------
  // Watchdog side.
  bit m_req_q;
  bit m_ack0;
  bit m_ack1;
  snap_t m_snap_q;
  bit m_snap_known;
  // Bus side.
  bit m_req0;
  bit m_req1;
  bit m_ack_q;
  snap_t m_mirror_q;
  bit m_mirror_known;
  bit m_new_q;
  bit m_valid_q;

  function automatic bit model_take();
    return m_ack1 == m_req_q;
  endfunction

  function automatic bit at_rest();
    return m_req0 == m_req_q && m_req1 == m_req_q && m_ack_q == m_req_q && m_ack0 == m_req_q &&
        m_ack1 == m_req_q;
  endfunction

  cmn_tb_pkg::cmn_tb_report report = new("wdog_snap_cdc");
  wdog_tb_ledger_pkg::latency_ledger load_ledger = new(
      "mirror load after the take", report, LOAD_MIN, LOAD_MAX
  );
  wdog_tb_ledger_pkg::latency_ledger retake_ledger = new(
      "next take after the acknowledge", report, RETAKE_MIN, RETAKE_MAX
  );
  wdog_tb_clk_pkg::wdog_clk_ctrl ctrl;

  // Snapshots taken and not yet in the mirror, oldest first (tracked only
  // outside a reset's aftermath, see the command-channel bench).
  snap_t taken[$];
  bit tracking;
  bit alone_aftermath;
  bit dut_assertions_on;
  bit started;

  longint unsigned takes;
  longint unsigned loads;
  longint unsigned loads_in_order;
  longint unsigned aftermath_loads;
  longint unsigned bus_compares;
  longint unsigned wd_compares;
  longint unsigned phase_hits[PHASE_BINS];
  time take_time;
  bit take_waiting;

  always @(negedge clks.wd_rst_n) begin
    m_req_q = 1'b0;
    m_ack0 = 1'b0;
    m_ack1 = 1'b0;
    m_snap_known = 1'b0;
    taken.delete();
    load_ledger.flush();
    retake_ledger.flush();
    tracking = 1'b0;
    take_waiting = 1'b0;
  end

  always @(negedge clks.bus_rst_n) begin
    m_req0 = 1'b0;
    m_req1 = 1'b0;
    m_ack_q = 1'b0;
    // The mirror reads 0 until the first snapshot (Registers).
    m_mirror_q = '0;
    m_mirror_known = 1'b1;
    m_new_q = 1'b0;
    m_valid_q = 1'b0;
    taken.delete();
    load_ledger.flush();
    retake_ledger.flush();
    tracking = 1'b0;
  end

  // Tracking restarts at an edge of either clock that finds the handshake
  // at rest (with a fast watchdog clock the rest lasts less than a bus
  // cycle).
  task automatic resume_tracking();
    if (!tracking && clks.wd_rst_n && clks.bus_rst_n && at_rest()) begin
      tracking = 1'b1;
      if (dut_assertions_on && alone_aftermath) $asserton(0, dut);
      alone_aftermath = 1'b0;
    end
  endtask

  always @(posedge clks.wd_clk) begin
    if (clks.wd_rst_n) begin
      resume_tracking();
      if (model_take()) begin
        m_snap_q = data_in;
        m_snap_known = 1'b1;
        m_req_q = !m_req_q;
        takes++;
        if (tracking) begin
          taken.push_back(data_in);
          load_ledger.launch(clks.bus_edges);
        end
        take_time = $time;
        take_waiting = 1'b1;
      end
      m_ack1 = m_ack0;
      m_ack0 = m_ack_q;
    end
  end

  always @(posedge clks.bus_clk) begin
    if (clks.bus_rst_n) begin
      bit arrive;
      if (take_waiting) begin
        int unsigned bin;
        bin = int'(($time - take_time) * PHASE_BINS / (2 * clks.bus_half));
        if (bin >= PHASE_BINS) bin = PHASE_BINS - 1;
        phase_hits[bin]++;
        take_waiting = 1'b0;
      end
      resume_tracking();
      arrive  = m_req1 != m_ack_q;
      m_ack_q = m_req1;
      m_req1  = m_req0;
      m_req0  = m_req_q;
      m_new_q = arrive;
      if (arrive) begin
        m_mirror_q = m_snap_q;
        m_mirror_known = m_snap_known;
        m_valid_q = 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Checks, 3 units after each edge.
  // -------------------------------------------------------------------------
  always @(posedge clks.wd_clk) begin
    #3;
    if (started) begin
      wd_compares++;
      if (take !== model_take())
        report.check_equal($sformatf("watchdog edge %0d take_o", clks.wd_edges), 64'(take),
                           64'(model_take()));
      else report.checks++;
      // The design takes at the coming edge: that closes the retake
      // latency of the acknowledge before it.
      if (take === 1'b1 && tracking && retake_ledger.launches.size() > 0)
        retake_ledger.arrive(clks.wd_edges + 1, $sformatf("(watchdog edge %0d)", clks.wd_edges + 1
                             ));
      if (tracking) retake_ledger.check_overdue(clks.wd_edges);
    end
  end

  always @(posedge clks.bus_clk) begin
    #3;
    if (started) begin
      bus_compares++;
      if (new_out !== m_new_q || valid_out !== m_valid_q)
        report.error($sformatf(
                     "bus edge %0d: new_o %0b valid_o %0b, the model has %0b %0b",
                     clks.bus_edges,
                     new_out,
                     valid_out,
                     m_new_q,
                     m_valid_q
                     ));
      report.checks += 2;
      if (m_mirror_known) begin
        report.checks++;
        if (data_out !== m_mirror_q)
          report.error(
              $sformatf(
              "bus edge %0d: data_o %h, the model's mirror %h", clks.bus_edges, data_out, m_mirror_q
              ));
      end
      if (new_out === 1'b1) begin
        loads++;
        if (taken.size() > 0) begin
          snap_t want;
          want = taken.pop_front();
          report.checks++;
          if (data_out !== want)
            report.error($sformatf(
                         "bus edge %0d: mirror %h is not the oldest snapshot taken, %h",
                         clks.bus_edges,
                         data_out,
                         want
                         ));
          else loads_in_order++;
          load_ledger.arrive(clks.bus_edges, $sformatf("(bus edge %0d)", clks.bus_edges));
          // The acknowledge toggled at this edge: the next take is due.
          retake_ledger.launch(clks.wd_edges);
        end else begin
          report.check(!tracking, $sformatf(
                       "bus edge %0d: a mirror load with no snapshot taken", clks.bus_edges));
          aftermath_loads++;
        end
      end
      if (tracking) load_ledger.check_overdue(clks.bus_edges);
    end
  end

  // A new snapshot word in every watchdog cycle, 1 unit after the edge.
  always @(posedge clks.wd_clk) begin
    #1;
    data_in = snap_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  end

  // -------------------------------------------------------------------------
  // The run: segments of random ratio and jitter, resets at random points.
  // -------------------------------------------------------------------------
  longint unsigned resets_of[3];

  initial begin
    int unsigned seed;
    int unsigned num_segments;
    int unsigned segment_takes;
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
    if (!$value$plusargs("segment_takes=%d", segment_takes)) segment_takes = 200;
    if (!$value$plusargs("reset_rate=%d", reset_rate)) reset_rate = 1;
    begin
      int unsigned hundredths;
      if ($value$plusargs("ratio_min=%d", hundredths)) ctrl.ratio_min = real'(hundredths) / 100.0;
      else ctrl.ratio_min = 0.05;
      if ($value$plusargs("ratio_max=%d", hundredths)) ctrl.ratio_max = real'(hundredths) / 100.0;
      else ctrl.ratio_max = 20.0;
    end
    sweep = $test$plusargs("sweep");
    void'($urandom(seed));
    dut_assertions_on = !$test$plusargs("dut_assertions_off");
    takes = 0;
    loads = 0;
    loads_in_order = 0;
    aftermath_loads = 0;
    bus_compares = 0;
    wd_compares = 0;
    foreach (phase_hits[bin]) phase_hits[bin] = 0;
    foreach (resets_of[kind]) resets_of[kind] = 0;
    data_in = '0;
    started = 1'b0;
    tracking = 1'b0;
    alone_aftermath = 1'b0;
    take_waiting = 1'b0;
    ctrl.set_ratio(8.0, 0);
    #10;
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
      seg_start   = takes;
      idle_cycles = 0;
      while (takes - seg_start < longint'(segment_takes)) begin
        longint unsigned count_before;
        count_before = takes;
        @(posedge clks.bus_clk);
        // A stalled handshake ends the run (a hang must not pass or time out).
        idle_cycles = (takes == count_before) ? idle_cycles + 1 : 0;
        if (idle_cycles > STALL_CYCLES) begin
          report.error($sformatf("no take for %0d bus cycles (handshake stuck)", STALL_CYCLES));
          report.finish();
        end
        if ($urandom_range(0, 9999) < reset_rate) begin
          int unsigned kind;
          kind = $urandom_range(0, 2);
          resets_of[kind]++;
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
    bins_hit = 0;
    foreach (phase_hits[bin]) if (phase_hits[bin] > 0) bins_hit++;
    report.target($sformatf(
                  "wdog_snap_cdc mirror load in bus clocks after the take: %s allowed %0d to %0d (make test, bench wdog_snap_cdc)",
                  load_ledger.summary(),
                  LOAD_MIN,
                  LOAD_MAX
                  ));
    report.target($sformatf(
                  "wdog_snap_cdc next take in watchdog clocks after the acknowledge: %s allowed %0d to %0d (make test, bench wdog_snap_cdc)",
                  retake_ledger.summary(),
                  RETAKE_MIN,
                  RETAKE_MAX
                  ));
    report.finish($sformatf(
                  {
                    ", %0d takes, %0d mirror loads, %0d in order, %0d in a reset's aftermath,",
                    " resets bus/watchdog/both %0d/%0d/%0d, take phase bins hit %0d of %0d,",
                    " %0d bus and %0d watchdog edges compared"
                  },
                  takes,
                  loads,
                  loads_in_order,
                  aftermath_loads,
                  resets_of[0],
                  resets_of[1],
                  resets_of[2],
                  bins_hit,
                  PHASE_BINS,
                  bus_compares,
                  wd_compares
                  ),
                  loads_in_order > 0 && bins_hit == PHASE_BINS && load_ledger.arrived > 0 &&
                      retake_ledger.arrived > 0 &&
                      (reset_rate == 0 || (resets_of[0] > 0 && resets_of[1] > 0 &&
                                           resets_of[2] > 0)));
  end

endmodule
