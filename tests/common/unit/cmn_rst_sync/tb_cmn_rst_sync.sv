// Unit bench of cmn_rst_sync, STAGES 2 (the default) and 3 side by side:
// assertion with no clock edge (clock running or stopped), release at the
// STAGES-th rising edge that sees rst_ni high, reset pulses shorter than a
// cycle at fixed phases of both clock phases and right before an edge,
// resets held over several edges, then random phases on a fixed seed.
module tb_cmn_rst_sync;

  // 400 MHz in picoseconds: rising edges PERIOD apart, the clock high for
  // the first half of each cycle and low for the second.
  localparam int PERIOD = 2500;
  localparam int HALF_PERIOD = PERIOD / 2;
  localparam int NUM_DUTS = 2;
  localparam int DEFAULT_STAGES = 2;
  localparam int STAGES_LONG = 3;
  localparam int STAGES_OF[NUM_DUTS] = '{DEFAULT_STAGES, STAGES_LONG};
  localparam int MAX_STAGES = STAGES_LONG;
  localparam int unsigned DEFAULT_CYCLES = 20000;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_REPORTS = 20;
  // The model's edge count saturates here, far above any STAGES.
  localparam int EDGES_SATURATE = 100;
  // A pulse that rises this close to the next rising edge counts as right
  // before it.
  localparam int EDGE_MARGIN = 2;
  // Holds over this many edges or more share the cover's last bin.
  localparam int MAX_HOLD_EDGES = 4;
  // The clock stays stopped this long in a stopped-clock episode.
  localparam int STOPPED_TIME = 4 * PERIOD;

  // Where a reset pulse shorter than a cycle falls and rises.
  typedef enum int {
    PULSE_HIGH_PHASE  = 0,
    PULSE_LOW_PHASE   = 1,
    PULSE_ACROSS_FALL = 2,
    PULSE_BEFORE_EDGE = 3
  } pulse_kind_e;
  localparam int NUM_PULSE_KINDS = 4;

  typedef enum int {
    TEST_ALL      = 0,
    TEST_DIRECTED = 1,
    TEST_RANDOM   = 2
  } test_e;

  logic clk;
  logic rst_n_in;
  logic rst_n_out[NUM_DUTS];
  bit clock_running;

  // Default STAGES, the specification's two flops.
  cmn_rst_sync u_dut_default (
      .clk_i (clk),
      .rst_ni(rst_n_in),
      .rst_no(rst_n_out[0])
  );

  cmn_rst_sync #(
      .STAGES(STAGES_LONG)
  ) u_dut_long (
      .clk_i (clk),
      .rst_ni(rst_n_in),
      .rst_no(rst_n_out[1])
  );

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  // A clock that can stop low: each cycle starts with its rising edge
  // half a period after the cycle is let run.
  initial begin
    clk = 1'b0;
    forever begin
      wait (clock_running);
      #HALF_PERIOD clk = 1'b1;
      #HALF_PERIOD clk = 1'b0;
    end
  end

  cmn_tb_pkg::cmn_tb_report results;
  bit armed;
  int unsigned releases_seen[NUM_DUTS];

  // Model, from the specification alone: the rising edges that saw rst_ni
  // high since it was last low, and those that saw it low since it fell.
  // Counted with blocking assignments at the edge, so they are up to date
  // before the design's flops change in the same time step.
  int edges_high;
  int edges_low;
  longint last_edge_time;
  longint last_fall_time;

  always @(posedge clk) begin
    last_edge_time = $time;
    if (rst_n_in === 1'b1) begin
      if (edges_high < EDGES_SATURATE) edges_high++;
    end else begin
      if (edges_low < EDGES_SATURATE) edges_low++;
    end
  end

  always @(negedge rst_n_in) begin
    last_fall_time = $time;
    edges_high = 0;
    edges_low = 0;
  end

  // Stimulus position: time since the last rising edge, as counted by its
  // own waits (meaningful while the clock runs).
  int time_in_cycle;

  // Cover: reset pulses shorter than a cycle by kind, seen by each instance
  // while it was out of reset; pulses during the release walk; high pulses
  // while rst_ni is held low; resets held over 1 to MAX_HOLD_EDGES edges;
  // assertions and releases while the clock is stopped.
  int unsigned cov_pulse[NUM_DUTS][NUM_PULSE_KINDS];
  int unsigned cov_walk_pulse[NUM_DUTS];
  int unsigned cov_high_pulse;
  int unsigned cov_hold_edges[MAX_HOLD_EDGES+1];
  int unsigned cov_stopped_assert;
  int unsigned cov_stopped_release;

  function automatic void report(string message);
    results.error($sformatf("t=%0t ps: %s", $time, message));
  endfunction

  function automatic string pulse_name(pulse_kind_e kind);
    case (kind)
      PULSE_HIGH_PHASE:  return "in the clock's high phase";
      PULSE_LOW_PHASE:   return "in the clock's low phase";
      PULSE_ACROSS_FALL: return "across the clock's falling edge";
      default:           return "right before a rising edge";
    endcase
  endfunction

  function automatic pulse_kind_e pulse_kind(int fall_offset, int rise_offset);
    if (rise_offset >= PERIOD - EDGE_MARGIN) return PULSE_BEFORE_EDGE;
    if (rise_offset < HALF_PERIOD) return PULSE_HIGH_PHASE;
    if (fall_offset >= HALF_PERIOD) return PULSE_LOW_PHASE;
    return PULSE_ACROSS_FALL;
  endfunction

  function automatic logic expected_out(int dut);
    return (rst_n_in === 1'b1) && (edges_high >= STAGES_OF[dut]);
  endfunction

  // Every transition of an output is checked where it happens: a rise only
  // at a rising edge, with rst_ni high, at exactly the STAGES-th edge that
  // saw it high; a fall only in the time step where rst_ni fell.
  for (genvar dut = 0; dut < NUM_DUTS; dut++) begin : g_monitor
    always @(posedge rst_n_out[dut]) begin
      if (armed) begin
        releases_seen[dut]++;
        results.checks++;
        if ($time != last_edge_time || rst_n_in !== 1'b1 || edges_high != STAGES_OF[dut]) begin
          report($sformatf(
                 "STAGES=%0d rst_no rose off its release edge (last edge at %0t, rst_ni %b, edges seeing it high %0d)",
                 STAGES_OF[dut],
                 last_edge_time,
                 rst_n_in,
                 edges_high
                 ));
        end
      end
    end
    always @(negedge rst_n_out[dut]) begin
      if (armed) begin
        results.checks++;
        if ($time != last_fall_time || rst_n_in !== 1'b0) begin
          report($sformatf(
                 "STAGES=%0d rst_no fell without rst_ni falling in the same time step (rst_ni %b, last fall at %0t)",
                 STAGES_OF[dut],
                 rst_n_in,
                 last_fall_time
                 ));
        end
      end
    end
  end

  task automatic check_levels(string where);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      logic want;
      want = expected_out(dut);
      results.checks++;
      if (rst_n_out[dut] !== want) begin
        report($sformatf(
               "STAGES=%0d %s: rst_no %b, expected %b (rst_ni %b, edges seeing it high %0d)",
               STAGES_OF[dut],
               where,
               rst_n_out[dut],
               want,
               rst_n_in,
               edges_high
               ));
      end
    end
  endtask

  task automatic advance_to(int offset);
    if (offset < time_in_cycle) begin
      report($sformatf("bench: drive at %0d ps asked for at %0d ps", offset, time_in_cycle));
    end else if (offset > time_in_cycle) begin
      #(offset - time_in_cycle);
      time_in_cycle = offset;
    end
  endtask

  // Waits for the next rising edge and checks 1 ps after it.
  task automatic next_edge();
    @(posedge clk);
    time_in_cycle = 0;
    #1;
    time_in_cycle = 1;
    check_levels("1 ps after a rising edge");
  endtask

  task automatic next_edges(int count);
    repeat (count) next_edge();
  endtask

  // Changes rst_ni offset ps after the last edge (never on an edge) and
  // checks the outputs 1 ps later if that is still before the next edge.
  task automatic drive_at(int offset, logic value);
    advance_to(offset);
    rst_n_in = value;
    if (offset + 1 < PERIOD) begin
      #1;
      time_in_cycle++;
      check_levels(value ? "1 ps after rst_ni rose" : "1 ps after rst_ni fell");
    end
  endtask

  // A low pulse of rst_ni inside one cycle, counted by kind for every
  // instance that was out of reset (or in its release walk) at the fall.
  task automatic low_pulse(int fall_offset, int rise_offset);
    pulse_kind_e kind;
    kind = pulse_kind(fall_offset, rise_offset);
    if (rst_n_in === 1'b1) begin
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        if (edges_high >= STAGES_OF[dut]) cov_pulse[dut][kind]++;
        else if (edges_high > 0) cov_walk_pulse[dut]++;
      end
    end
    drive_at(fall_offset, 1'b0);
    drive_at(rise_offset, 1'b1);
  endtask

  // A high pulse of rst_ni inside one cycle while it is held low.
  task automatic high_pulse(int rise_offset, int fall_offset);
    if (rst_n_in === 1'b0) cov_high_pulse++;
    drive_at(rise_offset, 1'b1);
    drive_at(fall_offset, 1'b0);
  endtask

  always @(posedge rst_n_in) begin
    if (armed && clock_running) begin
      cov_hold_edges[edges_low>MAX_HOLD_EDGES?MAX_HOLD_EDGES : edges_low]++;
    end
  end

  // The specification, stated a second time without the model: edge_count
  // rising edges after rst_ni rose, each instance is out of reset exactly
  // when edge_count >= STAGES.
  task automatic expect_release_walk(string name);
    for (int edge_count = 1; edge_count <= MAX_STAGES + 1; edge_count++) begin
      next_edge();
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        logic want;
        want = edge_count >= STAGES_OF[dut];
        results.check(rst_n_out[dut] === want, $sformatf(
                      "t=%0t ps: %s: STAGES=%0d rst_no %b at rising edge %0d after rst_ni rose, expected %b",
                      $time,
                      name,
                      STAGES_OF[dut],
                      rst_n_out[dut],
                      edge_count,
                      want
                      ));
      end
    end
  endtask

  // Both instances out of reset: rst_ni high over more than MAX_STAGES
  // edges; ends 1 ps after an edge.
  task automatic settle_released();
    next_edge();
    if (rst_n_in !== 1'b1) drive_at(HALF_PERIOD, 1'b1);
    next_edges(MAX_STAGES + 1);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      results.check(rst_n_out[dut] === 1'b1, $sformatf(
                    "t=%0t ps: STAGES=%0d not out of reset after %0d edges with rst_ni high",
                    $time,
                    STAGES_OF[dut],
                    MAX_STAGES + 1
                    ));
    end
  endtask

  // Directed: from out of reset, one low pulse inside a cycle, then the
  // release walk; rst_no low from the fall on.
  task automatic pulse_case(string name, int fall_offset, int rise_offset);
    settle_released();
    low_pulse(fall_offset, rise_offset);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      results.check(rst_n_out[dut] === 1'b0, $sformatf(
                    "t=%0t ps: %s: STAGES=%0d rst_no %b after a reset pulse, expected 0",
                    $time,
                    name,
                    STAGES_OF[dut],
                    rst_n_out[dut]
                    ));
    end
    expect_release_walk(name);
  endtask

  // Directed: a reset held over hold_edges rising edges.
  task automatic hold_case(int hold_edges);
    string name;
    name = $sformatf("reset held over %0d edges", hold_edges);
    settle_released();
    drive_at($urandom_range(PERIOD - 2, 1), 1'b0);
    next_edges(hold_edges);
    drive_at($urandom_range(PERIOD - 1, 1), 1'b1);
    expect_release_walk(name);
  endtask

  // The clock stops low (called right after an edge), rst_ni moves while
  // it is stopped, and the clock starts again.
  task automatic stop_clock();
    clock_running = 1'b0;
    @(negedge clk);
    #1;
    check_levels("clock stopped");
  endtask

  task automatic start_clock();
    clock_running = 1'b1;
    next_edge();
  endtask

  task automatic stopped_drive(int delay, logic value);
    #delay;
    if (value === 1'b0 && rst_n_in === 1'b1 && edges_high >= STAGES_OF[0]) cov_stopped_assert++;
    if (value === 1'b1 && rst_n_in === 1'b0) cov_stopped_release++;
    rst_n_in = value;
    #1;
    check_levels(
        value ? "1 ps after rst_ni rose, clock stopped" : "1 ps after rst_ni fell, clock stopped");
  endtask

  task automatic directed_cases();
    // The pulse that falls 200 ps into the low phase and rises 400 ps
    // later, before the next rising edge.
    pulse_case("pulse 200 ps into the low phase, 400 ps wide", HALF_PERIOD + 200,
               HALF_PERIOD + 600);
    pulse_case("1 ps pulse at the start of the low phase", HALF_PERIOD, HALF_PERIOD + 1);
    pulse_case("pulse late in the low phase", PERIOD - 700, PERIOD - 300);
    pulse_case("1 ps pulse 1 ps after a rising edge", 1, 2);
    pulse_case("pulse 200 ps into the high phase, 400 ps wide", 200, 600);
    pulse_case("pulse at the end of the high phase", HALF_PERIOD - 300, HALF_PERIOD - 1);
    pulse_case("pulse across the clock's falling edge", HALF_PERIOD - 200, HALF_PERIOD + 200);
    pulse_case("pulse ending 1 ps before a rising edge", PERIOD - 401, PERIOD - 1);
    pulse_case("1 ps pulse 2 ps before a rising edge", PERIOD - 2, PERIOD - 1);
    pulse_case("pulse over almost the whole cycle", 1, PERIOD - 1);

    // Two pulses in one cycle, one in each clock phase.
    settle_released();
    low_pulse(200, 400);
    low_pulse(HALF_PERIOD + 200, HALF_PERIOD + 600);
    expect_release_walk("two pulses in one cycle");

    // Pulses during the release walk restart it: one edge in (both
    // instances walking), two edges in (STAGES=3 still walking).
    for (int edges_in = 1; edges_in < MAX_STAGES; edges_in++) begin
      settle_released();
      drive_at(HALF_PERIOD + 200, 1'b0);
      next_edge();
      drive_at(HALF_PERIOD + 300, 1'b1);
      next_edges(edges_in);
      low_pulse(HALF_PERIOD + 200, HALF_PERIOD + 600);
      expect_release_walk($sformatf("pulse %0d edges into the release walk", edges_in));
    end

    // High pulses while rst_ni is held low: between two edges no edge sees
    // rst_ni high, so nothing is released; one that spans one edge counts
    // that edge only, fewer than STAGES.
    settle_released();
    drive_at(HALF_PERIOD + 200, 1'b0);
    next_edge();
    high_pulse(HALF_PERIOD + 200, HALF_PERIOD + 600);
    next_edge();
    high_pulse(1, HALF_PERIOD);
    next_edges(MAX_STAGES + 1);
    drive_at(PERIOD - 200, 1'b1);
    next_edge();
    drive_at(200, 1'b0);
    next_edges(MAX_STAGES + 1);
    drive_at(HALF_PERIOD, 1'b1);
    expect_release_walk("release after high pulses while held");

    // Resets held over several edges.
    for (int hold_edges = 1; hold_edges <= MAX_HOLD_EDGES + 1; hold_edges++) hold_case(hold_edges);

    // Assertion and release with the clock stopped: low at once, no release
    // until STAGES edges of the restarted clock.
    settle_released();
    stop_clock();
    stopped_drive(300, 1'b0);
    stopped_drive(STOPPED_TIME, 1'b1);
    #STOPPED_TIME;
    check_levels("released rst_ni, clock still stopped");
    clock_running = 1'b1;
    expect_release_walk("release with the clock stopped");

    // A pulse while the clock is stopped.
    settle_released();
    stop_clock();
    stopped_drive(300, 1'b0);
    stopped_drive(400, 1'b1);
    #STOPPED_TIME;
    check_levels("pulse with the clock stopped");
    clock_running = 1'b1;
    expect_release_walk("pulse with the clock stopped");
  endtask

  // Random offsets of a low pulse inside one cycle, of a random kind.
  task automatic random_low_pulse();
    int fall_offset;
    int rise_offset;
    case ($urandom_range(
        NUM_PULSE_KINDS - 1, 0
    ))
      PULSE_HIGH_PHASE: begin
        fall_offset = $urandom_range(HALF_PERIOD - 2, 1);
        rise_offset = $urandom_range(HALF_PERIOD - 1, fall_offset + 1);
      end
      PULSE_LOW_PHASE: begin
        fall_offset = $urandom_range(PERIOD - EDGE_MARGIN - 2, HALF_PERIOD);
        rise_offset = $urandom_range(PERIOD - EDGE_MARGIN - 1, fall_offset + 1);
      end
      PULSE_ACROSS_FALL: begin
        fall_offset = $urandom_range(HALF_PERIOD - 1, 1);
        rise_offset = $urandom_range(PERIOD - EDGE_MARGIN - 1, HALF_PERIOD);
      end
      default: begin
        fall_offset = $urandom_range(PERIOD - 2, 1);
        rise_offset = $urandom_range(PERIOD - 1, PERIOD - EDGE_MARGIN);
        if (rise_offset <= fall_offset) rise_offset = fall_offset + 1;
      end
    endcase
    low_pulse(fall_offset, rise_offset);
  endtask

  // Random cycles: toggles, low and high pulses at random phases, two
  // pulses in a cycle, and now and then a stopped-clock episode.
  task automatic random_cycles(int unsigned num_cycles);
    for (int unsigned cycle = 0; cycle < num_cycles; cycle++) begin
      int first;
      int second;
      next_edge();
      first  = $urandom_range(PERIOD - 3, 1);
      second = $urandom_range(PERIOD - 1, first + 1);
      case ($urandom_range(
          39, 0
      ))
        0, 1, 2, 3, 4, 5: drive_at($urandom_range(PERIOD - 1, 1), ~rst_n_in);
        6, 7, 8, 9, 10, 11, 12: begin
          if (rst_n_in === 1'b1) random_low_pulse();
          else high_pulse(first, second);
        end
        13: begin
          if (rst_n_in === 1'b1) begin
            low_pulse($urandom_range(HALF_PERIOD - 2, 1), HALF_PERIOD - 1);
            low_pulse($urandom_range(PERIOD - 3, HALF_PERIOD), PERIOD - 1);
          end
        end
        14: begin
          if ($urandom_range(9, 0) == 0) begin
            stop_clock();
            stopped_drive($urandom_range(STOPPED_TIME, 1), ~rst_n_in);
            if ($urandom_range(1, 0) == 1)
              stopped_drive($urandom_range(STOPPED_TIME, 1), ~rst_n_in);
            #($urandom_range(STOPPED_TIME, 1));
            check_levels("clock still stopped");
            start_clock();
          end
        end
        default: begin
        end
      endcase
    end
  endtask

  function automatic bit cover_met(test_e test);
    bit met;
    met = 1'b1;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int kind = 0; kind < NUM_PULSE_KINDS; kind++) begin
        if (cov_pulse[dut][kind] == 0) begin
          report($sformatf(
                 "cover: STAGES=%0d saw no reset pulse %s",
                 STAGES_OF[dut],
                 pulse_name(
                     pulse_kind_e'(kind)
                 )
                 ));
          met = 1'b0;
        end
      end
      if (cov_walk_pulse[dut] == 0) begin
        report($sformatf("cover: STAGES=%0d saw no pulse in its release walk", STAGES_OF[dut]));
        met = 1'b0;
      end
      if (releases_seen[dut] == 0) begin
        report($sformatf("cover: STAGES=%0d never released", STAGES_OF[dut]));
        met = 1'b0;
      end
    end
    for (int hold = 1; hold <= MAX_HOLD_EDGES; hold++) begin
      if (cov_hold_edges[hold] == 0) begin
        report($sformatf("cover: no reset held over %0d edges", hold));
        met = 1'b0;
      end
    end
    if (cov_high_pulse == 0 || cov_stopped_assert == 0 || cov_stopped_release == 0) begin
      report($sformatf(
             "cover: high pulses in reset %0d, assertions %0d and releases %0d with the clock stopped",
             cov_high_pulse,
             cov_stopped_assert,
             cov_stopped_release
             ));
      met = 1'b0;
    end
    if (test == TEST_RANDOM && cov_hold_edges[0] == 0) begin
      report("cover: no random pulse inside one cycle");
      met = 1'b0;
    end
    return met;
  endfunction

  initial begin
    int seed;
    int unsigned num_cycles;
    string test_name;
    test_e test;
    bit met;
    process stimulus;
    results = new("tb_cmn_rst_sync", MAX_REPORTS);
    armed = 1'b0;
    clock_running = 1'b0;
    edges_high = 0;
    edges_low = 0;
    last_edge_time = -1;
    last_fall_time = -1;
    time_in_cycle = 0;
    cov_high_pulse = 0;
    cov_stopped_assert = 0;
    cov_stopped_release = 0;
    foreach (releases_seen[dut]) releases_seen[dut] = 0;
    foreach (cov_pulse[dut, kind]) cov_pulse[dut][kind] = 0;
    foreach (cov_walk_pulse[dut]) cov_walk_pulse[dut] = 0;
    foreach (cov_hold_edges[hold]) cov_hold_edges[hold] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = DEFAULT_CYCLES;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    case (test_name)
      "all": test = TEST_ALL;
      "directed": test = TEST_DIRECTED;
      "random": test = TEST_RANDOM;
      default: begin
        test = TEST_ALL;
        report($sformatf("bench: unknown +test=%s", test_name));
      end
    endcase
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_cmn_rst_sync: +test=%s seed %0d, %0d random cycles", test_name, seed, num_cycles);

    // The flops start in their random state, for which nothing is
    // specified: the first assertion comes before any rising edge. By
    // default it comes while the clock is still stopped and the clock
    // starts later; with +clock_first the clock runs from time 0 and reset
    // falls before its first rising edge.
    rst_n_in = 1'b1;
    if ($test$plusargs("clock_first")) begin
      clock_running = 1'b1;
      #($urandom_range(HALF_PERIOD - 2, 1));
      armed = 1'b1;
      rst_n_in = 1'b0;
      #1;
      check_levels("first assertion, clock running");
      @(posedge clk);
      time_in_cycle = 0;
      #1;
      time_in_cycle = 1;
    end else begin
      #($urandom_range(3 * PERIOD, 1));
      armed = 1'b1;
      rst_n_in = 1'b0;
      #1;
      check_levels("first assertion, clock stopped");
      #($urandom_range(3 * PERIOD, 1));
      check_levels("clock still stopped");
      start_clock();
    end
    next_edges($urandom_range(3, 0));
    drive_at($urandom_range(PERIOD - 1, 1), 1'b1);
    expect_release_walk("first release");

    if (test != TEST_RANDOM) directed_cases();
    if (test != TEST_DIRECTED) random_cycles(num_cycles);
    settle_released();

    $display("COVER releases STAGES=%0d %0d, STAGES=%0d %0d", STAGES_OF[0], releases_seen[0],
             STAGES_OF[1], releases_seen[1]);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      $display(
          "COVER STAGES=%0d pulses out of reset: high phase %0d, low phase %0d, across the fall %0d, before an edge %0d; in the walk %0d",
          STAGES_OF[dut], cov_pulse[dut][PULSE_HIGH_PHASE], cov_pulse[dut][PULSE_LOW_PHASE],
          cov_pulse[dut][PULSE_ACROSS_FALL], cov_pulse[dut][PULSE_BEFORE_EDGE],
          cov_walk_pulse[dut]);
    end
    $display("COVER rst_ni low over 0/1/2/3/4+ edges: %0d/%0d/%0d/%0d/%0d", cov_hold_edges[0],
             cov_hold_edges[1], cov_hold_edges[2], cov_hold_edges[3], cov_hold_edges[4]);
    $display("COVER high pulses in reset %0d; clock stopped: assertions %0d, releases %0d",
             cov_high_pulse, cov_stopped_assert, cov_stopped_release);
    met = cover_met(test);
    results.finish($sformatf(
                   ", releases %0d/%0d, +test=%s, seed %0d",
                   releases_seen[0],
                   releases_seen[1],
                   test_name,
                   seed
                   ), met);
  end

endmodule
