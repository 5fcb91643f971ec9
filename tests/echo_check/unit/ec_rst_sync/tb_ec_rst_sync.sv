// Unit bench of ec_rst_sync (default STAGES and STAGES = 3): asynchronous
// assert in the same time step, with or without a running clock, release
// exactly STAGES clock edges after rst_ni rises, low and high glitches at
// random points of the cycle, and single-bit upsets of the three chains in
// reset, during the release walk and after the release; the ready flag
// follows the same release as rst_no at every point.
module tb_ec_rst_sync;

  localparam int unsigned NUM_CYCLES = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int NUM_DUTS = 2;
  localparam int DEFAULT_STAGES = 2;
  localparam int STAGES_LONG = 3;
  localparam int STAGES_OF[NUM_DUTS] = '{DEFAULT_STAGES, STAGES_LONG};
  // Clock period in time units: rising edges at multiples of PERIOD.
  localparam int PERIOD = 10;
  // The specification's three identical chains under a 2-of-3 vote.
  localparam int NUM_CHAINS = 3;
  localparam int MAX_STAGES = STAGES_LONG;
  // In the random cycles, an upset is planted in about one cycle in
  // UPSET_ONE_IN while no earlier upset is still in flight.
  localparam int UPSET_ONE_IN = 4;
  // Edges after the release before an upset counts as long after it.
  localparam int LONG_AFTER_EDGES = 2 * MAX_STAGES;
  // Points of the sweep: every bit of every chain of both instances, once
  // in reset, once at each step of the release walk and once long after.
  localparam int SWEEP_POINTS = NUM_CHAINS * DEFAULT_STAGES * (DEFAULT_STAGES + 2)
      + NUM_CHAINS * STAGES_LONG * (STAGES_LONG + 2);

  typedef enum int {
    PHASE_RESET    = 0,
    PHASE_WALK     = 1,
    PHASE_RELEASED = 2
  } phase_e;
  localparam int NUM_PHASES = 3;

  // The chains of one instance, each zero-extended to MAX_STAGES bits.
  typedef logic [NUM_CHAINS-1:0][MAX_STAGES-1:0] chains_t;

  typedef struct {
    int dut;
    int chain;
    int bit_index;
  } upset_t;

  logic clk;
  logic rst_n_in;
  logic rst_n_out[NUM_DUTS];
  // The ready flag: the same release as rst_no, a vote of its own.
  logic ready_out[NUM_DUTS];

  int unsigned releases_seen[NUM_DUTS];
  int unsigned ready_releases_seen[NUM_DUTS];
  // Time of the last rise of each output, to tell that both rose together.
  longint last_release_time[NUM_DUTS];
  longint last_ready_time[NUM_DUTS];
  int unsigned glitches;
  bit armed;
  // The clock is held low until the stimulus lets it run.
  bit clock_running;
  // Model: rising edges seen since rst_ni last rose (saturating).
  int edges_since_release;
  longint last_edge_time;
  longint last_fall_time;

  // The upset in flight: planted, and its chain not yet equal to the other
  // two again. At most one is in flight, so every upset is a single one.
  bit upset_in_flight;
  upset_t active_upset;
  phase_e active_phase;
  int active_walk_step;
  int unsigned edges_since_upset;
  // Errors counted when it was planted: any later error belongs to it.
  int unsigned errors_before_upset;
  // State just before the upset, checked one time unit after it.
  chains_t chains_before_upset;
  logic level_before_upset[NUM_DUTS];
  logic ready_before_upset[NUM_DUTS];
  // Where the stimulus is in the current cycle: time units since the last
  // edge, as counted by its own waits.
  int time_in_cycle;
  // An upset waiting for its point, in time units after the last edge.
  bit upset_scheduled;
  upset_t scheduled_upset;
  int upset_offset;
  // Sources of the force that plants an upset; released in the same step.
  logic [NUM_CHAINS-1:0][DEFAULT_STAGES-1:0] upset_value_default;
  logic [NUM_CHAINS-1:0][STAGES_LONG-1:0] upset_value_long;

  // Upset cover: by instance and phase, of the random ones alone, by step
  // of the release walk, by direction, by edges until the chain matched the
  // other two again, and with rst_ni moving while one was in flight.
  int unsigned cov_upsets[NUM_DUTS][NUM_PHASES];
  int unsigned cov_random_upsets[NUM_DUTS][NUM_PHASES];
  int unsigned cov_walk_step[NUM_DUTS][MAX_STAGES];
  int unsigned cov_upset_to_one[NUM_PHASES];
  int unsigned cov_upset_to_zero[NUM_PHASES];
  int unsigned cov_refill_edges[MAX_STAGES+1];
  int unsigned cov_reset_move_in_flight;
  // Upsets during which an error was counted, by instance and phase.
  int unsigned failed_upsets[NUM_DUTS][NUM_PHASES];
  int unsigned upsets_planted;
  int unsigned sweep_points_done;
  int unsigned random_upsets_dropped;

  ec_rst_sync u_dut_default (
      .clk_i  (clk),
      .rst_ni (rst_n_in),
      .rst_no (rst_n_out[0]),
      .ready_o(ready_out[0])
  );

  ec_rst_sync #(
      .STAGES(STAGES_LONG)
  ) u_dut_long (
      .clk_i  (clk),
      .rst_ni (rst_n_in),
      .rst_no (rst_n_out[1]),
      .ready_o(ready_out[1])
  );

  ec_tb_clock #(
      .HALF_PERIOD(PERIOD / 2)
  ) u_clock (
      .run_i           (clock_running),
      .watchdog_limit_i(WATCHDOG_CYCLES),
      .clk_o           (clk)
  );

  // The model counts edges with blocking assignments, so it is updated
  // before the design's flops change in the same time step.
  always @(posedge clk) begin
    last_edge_time = $time;
    if (rst_n_in === 1'b1 && edges_since_release < 100) edges_since_release++;
    if (upset_in_flight) edges_since_upset++;
  end

  always @(negedge rst_n_in) begin
    last_fall_time = $time;
    edges_since_release = 0;
  end

  always @(posedge rst_n_in) edges_since_release = 0;

  // Built when the stimulus starts; the monitors touch it only once armed.
  ec_tb_pkg::ec_tb_report results;

  // The error line names the time of the failing check.
  function automatic void report(string message);
    results.error($sformatf("t=%0t: %s", $time, message));
  endfunction

  function automatic string phase_name(phase_e phase);
    case (phase)
      PHASE_RESET: return "in reset";
      PHASE_WALK:  return "during the release walk";
      default:     return "after the release";
    endcase
  endfunction

  function automatic string upset_name(upset_t upset);
    return $sformatf("STAGES=%0d chain %0d bit %0d", STAGES_OF[upset.dut], upset.chain,
                     upset.bit_index);
  endfunction

  // Appended to an output error: the upset in flight, if any.
  function automatic string in_flight_note();
    string upset;
    string phase;
    if (!upset_in_flight) return "";
    upset = upset_name(active_upset);
    phase = phase_name(active_phase);
    return $sformatf(
        " (upset in flight: %s, planted %s, %0d edges ago)", upset, phase, edges_since_upset
    );
  endfunction

  // Every transition of an output is checked where it happens: a rise only
  // at a clock edge, with rst_ni high, at exactly the STAGES-th edge; a fall
  // only in the time step where rst_ni fell.
  for (genvar dut = 0; dut < NUM_DUTS; dut++) begin : g_monitor
    always @(posedge rst_n_out[dut]) begin
      if (armed) begin
        results.checks++;
        releases_seen[dut]++;
        last_release_time[dut] = $time;
        if ($time != last_edge_time || rst_n_in !== 1'b1 || edges_since_release != STAGES_OF[dut])
        begin
          report($sformatf(
                 "STAGES=%0d rst_no rose off its edge (edges since release %0d)%s",
                 STAGES_OF[dut],
                 edges_since_release,
                 in_flight_note()
                 ));
        end
      end
    end
    always @(negedge rst_n_out[dut]) begin
      if (armed) begin
        results.checks++;
        if ($time != last_fall_time) begin
          report($sformatf(
                 "STAGES=%0d rst_no fell without rst_ni falling%s", STAGES_OF[dut], in_flight_note()
                 ));
        end
      end
    end
    // The ready flag moves where rst_no does: it rises at the STAGES-th edge
    // that sees rst_ni high and falls in the time step where rst_ni falls.
    always @(posedge ready_out[dut]) begin
      if (armed) begin
        results.checks++;
        ready_releases_seen[dut]++;
        last_ready_time[dut] = $time;
        if ($time != last_edge_time || rst_n_in !== 1'b1 || edges_since_release != STAGES_OF[dut])
        begin
          report($sformatf(
                 "STAGES=%0d ready_o rose off its edge (edges since release %0d)%s",
                 STAGES_OF[dut],
                 edges_since_release,
                 in_flight_note()
                 ));
        end
      end
    end
    always @(negedge ready_out[dut]) begin
      if (armed) begin
        results.checks++;
        if ($time != last_fall_time) begin
          report(
              $sformatf(
              "STAGES=%0d ready_o fell without rst_ni falling%s", STAGES_OF[dut], in_flight_note()
              ));
        end
      end
    end
  end

  task automatic check_levels(string where);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      logic expected;
      expected = (rst_n_in === 1'b1) && (edges_since_release >= STAGES_OF[dut]);
      results.checks++;
      if (rst_n_out[dut] !== expected) begin
        report($sformatf(
               "STAGES=%0d %s: rst_no %b, expected %b (rst_ni %b, edges %0d)%s",
               STAGES_OF[dut],
               where,
               rst_n_out[dut],
               expected,
               rst_n_in,
               edges_since_release,
               in_flight_note()
               ));
      end
      results.checks++;
      if (ready_out[dut] !== expected) begin
        report($sformatf(
               "STAGES=%0d %s: ready_o %b, expected %b (rst_ni %b, edges %0d)%s",
               STAGES_OF[dut],
               where,
               ready_out[dut],
               expected,
               rst_n_in,
               edges_since_release,
               in_flight_note()
               ));
      end
      // Released: both rose at the same edge.
      if (expected) begin
        results.checks++;
        if (last_ready_time[dut] != last_release_time[dut]) begin
          report($sformatf(
                 "STAGES=%0d %s: ready_o rose at t=%0t, rst_no at t=%0t",
                 STAGES_OF[dut],
                 where,
                 last_ready_time[dut],
                 last_release_time[dut]
                 ));
        end
      end
    end
  endtask

  // The chains as the design holds them, read through the hierarchy.
  function automatic chains_t read_chains(int dut);
    chains_t chains;
    chains = '0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      if (dut == 0) chains[chain][DEFAULT_STAGES-1:0] = u_dut_default.sync_q[chain];
      else chains[chain][STAGES_LONG-1:0] = u_dut_long.sync_q[chain];
    end
    return chains;
  endfunction

  // Ends the upset in flight, counting it as failed if an error came after
  // it was planted.
  function automatic void end_upset();
    if (results.errors != errors_before_upset) failed_upsets[active_upset.dut][active_phase]++;
    upset_in_flight = 1'b0;
  endfunction

  // The chains are identical and see the same clock and reset, so any two
  // chains that no upset has hit hold the same bits. The hit chain must
  // equal the other two again within STAGES edges of the upset (at once if
  // rst_ni falls); when it does, the upset is over.
  function automatic void check_chains(string where, bit at_edge);
    string upset;
    string phase;
    int unsigned refill_edges;
    if (!armed) return;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      chains_t chains;
      bit hit_here;
      int reference_chain;
      chains = read_chains(dut);
      hit_here = upset_in_flight && active_upset.dut == dut;
      reference_chain = hit_here ? (active_upset.chain + 1) % NUM_CHAINS : 0;
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        if (chain != reference_chain && !(hit_here && chain == active_upset.chain)) begin
          results.checks++;
          if (chains[chain] !== chains[reference_chain]) begin
            report($sformatf(
                   "STAGES=%0d %s: chain %0d holds %b, chain %0d %b, with no upset in either",
                   STAGES_OF[dut],
                   where,
                   chain,
                   chains[chain],
                   reference_chain,
                   chains[reference_chain]
                   ));
          end
        end
      end
      if (hit_here) begin
        results.checks++;
        if (chains[active_upset.chain] === chains[reference_chain]) begin
          refill_edges = edges_since_upset;
          if (refill_edges > MAX_STAGES) refill_edges = MAX_STAGES;
          cov_refill_edges[refill_edges]++;
          end_upset();
        end else if (at_edge && edges_since_upset >= STAGES_OF[dut]) begin
          upset = upset_name(active_upset);
          phase = phase_name(active_phase);
          report($sformatf(
                 "%s: hit chain %b, other chains %b, %0d edges after an upset planted %s",
                 upset,
                 chains[active_upset.chain],
                 chains[reference_chain],
                 edges_since_upset,
                 phase
                 ));
          end_upset();
        end
      end
    end
  endfunction

  function automatic phase_e phase_of(int stages);
    if (rst_n_in !== 1'b1) return PHASE_RESET;
    if (edges_since_release < stages) return PHASE_WALK;
    return PHASE_RELEASED;
  endfunction

  // Flips one bit of one chain by forcing the whole chain array to its
  // current value with that bit inverted and releasing it at once: the flop
  // keeps the flipped value until its next clock edge or reset.
  task automatic plant_upset(upset_t upset);
    chains_t chains;
    string   name;
    name = upset_name(upset);
    if (upset_in_flight) report($sformatf("bench: second upset %s while one is in flight", name));
    chains = read_chains(upset.dut);
    chains_before_upset = chains;
    foreach (level_before_upset[dut]) level_before_upset[dut] = rst_n_out[dut];
    foreach (ready_before_upset[dut]) ready_before_upset[dut] = ready_out[dut];
    active_upset = upset;
    active_phase = phase_of(STAGES_OF[upset.dut]);
    active_walk_step = edges_since_release;
    cov_upsets[upset.dut][active_phase]++;
    if (active_phase == PHASE_WALK) cov_walk_step[upset.dut][active_walk_step]++;
    if (chains[upset.chain][upset.bit_index]) cov_upset_to_zero[active_phase]++;
    else cov_upset_to_one[active_phase]++;
    upsets_planted++;
    upset_in_flight = 1'b1;
    edges_since_upset = 0;
    errors_before_upset = results.errors;
    if (upset.dut == 0) begin
      upset_value_default = u_dut_default.sync_q;
      upset_value_default[upset.chain][upset.bit_index] =
          ~upset_value_default[upset.chain][upset.bit_index];
      force u_dut_default.sync_q = upset_value_default;
      release u_dut_default.sync_q;
    end else begin
      upset_value_long = u_dut_long.sync_q;
      upset_value_long[upset.chain][upset.bit_index] =
          ~upset_value_long[upset.chain][upset.bit_index];
      force u_dut_long.sync_q = upset_value_long;
      release u_dut_long.sync_q;
    end
  endtask

  // One time unit after an upset, before any edge: the bit has flipped, no
  // output has moved, and the outputs still follow the model.
  task automatic check_after_upset();
    chains_t expected;
    chains_t chains;
    string   upset;
    expected = chains_before_upset;
    expected[active_upset.chain][active_upset.bit_index] =
        ~expected[active_upset.chain][active_upset.bit_index];
    chains = read_chains(active_upset.dut);
    upset = upset_name(active_upset);
    results.checks++;
    if (chains !== expected) begin
      report($sformatf("%s: upset did not land: chains %b, expected %b", upset, chains, expected));
    end
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      results.checks++;
      if (rst_n_out[dut] !== level_before_upset[dut]) begin
        report($sformatf(
               "STAGES=%0d rst_no moved from %b to %b on an upset%s",
               STAGES_OF[dut],
               level_before_upset[dut],
               rst_n_out[dut],
               in_flight_note()
               ));
      end
      results.checks++;
      if (ready_out[dut] !== ready_before_upset[dut]) begin
        report($sformatf(
               "STAGES=%0d ready_o moved from %b to %b on an upset%s",
               STAGES_OF[dut],
               ready_before_upset[dut],
               ready_out[dut],
               in_flight_note()
               ));
      end
    end
    check_levels("right after an upset");
    check_chains("right after an upset", 1'b0);
  endtask

  // Asks for an upset at a random point from earliest to two time units
  // before the next edge.
  function automatic void schedule_upset(upset_t upset, int earliest);
    upset_scheduled = 1'b1;
    scheduled_upset = upset;
    upset_offset = $urandom_range(PERIOD - 2, earliest);
  endfunction

  function automatic upset_t random_upset();
    upset_t upset;
    upset.dut = $urandom_range(NUM_DUTS - 1, 0);
    upset.chain = $urandom_range(NUM_CHAINS - 1, 0);
    upset.bit_index = $urandom_range(STAGES_OF[upset.dut] - 1, 0);
    return upset;
  endfunction

  // Waits until offset time units after the last edge. A scheduled upset is
  // planted on the way at its point, or at the first free point after it
  // when a change of rst_ni holds that point, and checked one unit later.
  task automatic advance_to(int offset);
    while (time_in_cycle < offset) begin
      if (upset_scheduled && time_in_cycle >= upset_offset) begin
        upset_scheduled = 1'b0;
        plant_upset(scheduled_upset);
        #1;
        time_in_cycle++;
        check_after_upset();
      end else begin
        #1;
        time_in_cycle++;
      end
    end
  endtask

  // Plants a scheduled upset not yet planted, while there is room before
  // the next edge for it and its check; otherwise it is dropped.
  task automatic finish_cycle();
    if (upset_scheduled) advance_to(PERIOD - 1);
    if (upset_scheduled) begin
      upset_scheduled = 1'b0;
      random_upsets_dropped++;
    end
  endtask

  // Waits for the next edge and checks one time unit after it.
  task automatic next_edge();
    @(posedge clk);
    #1;
    time_in_cycle = 1;
    check_levels("after the edge");
    check_chains("after the edge", 1'b1);
  endtask

  // Changes rst_ni at an offset inside the cycle (never on an edge) and
  // checks the outputs one time unit later, still before the next edge.
  task automatic drive_at(int offset, logic value);
    advance_to(offset);
    if (upset_in_flight && rst_n_in !== value) cov_reset_move_in_flight++;
    rst_n_in = value;
    #1;
    time_in_cycle++;
    check_levels(value ? "after rst_ni rose" : "after rst_ni fell");
    check_chains(value ? "after rst_ni rose" : "after rst_ni fell", 1'b0);
  endtask

  // One point of the sweep, from a fresh reset asserted between edges and
  // held over one or two edges: the upset in reset, at walk_step edges
  // into the release, or long after it. rst_ni then stays where it is until
  // the hit chain must have refilled.
  task automatic sweep_point(upset_t upset, phase_e phase, int walk_step);
    int unsigned planted_before;
    int wait_edges;
    string name;
    string planted_phase;
    string meant_phase;
    next_edge();
    drive_at($urandom_range(PERIOD - 2, 2), 1'b0);
    repeat ($urandom_range(2, 1)) next_edge();
    if (phase == PHASE_RESET) begin
      schedule_upset(upset, 2);
    end else begin
      drive_at($urandom_range(PERIOD - 4, 2), 1'b1);
      wait_edges = phase == PHASE_WALK ? walk_step : LONG_AFTER_EDGES + $urandom_range(3, 0);
      repeat (wait_edges) next_edge();
      schedule_upset(upset, time_in_cycle);
    end
    planted_before = upsets_planted;
    finish_cycle();
    name = upset_name(upset);
    planted_phase = phase_name(active_phase);
    meant_phase = phase_name(phase);
    if (upsets_planted != planted_before + 1) begin
      report($sformatf("bench: sweep upset %s not planted", name));
    end else if (active_phase != phase || (phase == PHASE_WALK && active_walk_step != walk_step))
    begin
      report($sformatf(
             "bench: sweep upset %s planted %s step %0d, meant %s step %0d",
             name,
             planted_phase,
             active_walk_step,
             meant_phase,
             walk_step
             ));
    end else begin
      sweep_points_done++;
    end
    repeat (STAGES_OF[upset.dut] + 1) next_edge();
  endtask

  task automatic upset_sweep();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        int steps;
        steps = phase == PHASE_WALK ? STAGES_OF[dut] : 1;
        for (int walk_step = 0; walk_step < steps; walk_step++) begin
          for (int chain = 0; chain < NUM_CHAINS; chain++) begin
            for (int bit_index = 0; bit_index < STAGES_OF[dut]; bit_index++) begin
              upset_t upset;
              upset.dut = dut;
              upset.chain = chain;
              upset.bit_index = bit_index;
              sweep_point(upset, phase_e'(phase), walk_step);
            end
          end
        end
      end
    end
  endtask

  // Every phase of every instance and every walk step saw an upset.
  function automatic bit upset_cover_met();
    bit met;
    met = 1'b1;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        if (cov_upsets[dut][phase] == 0) begin
          report($sformatf("STAGES=%0d no upset %s", STAGES_OF[dut], phase_name(phase_e'(phase))));
          met = 1'b0;
        end
      end
      for (int step = 0; step < STAGES_OF[dut]; step++) begin
        if (cov_walk_step[dut][step] == 0) begin
          report($sformatf("STAGES=%0d no upset at walk step %0d", STAGES_OF[dut], step));
          met = 1'b0;
        end
      end
    end
    return met;
  endfunction

  initial begin
    int seed;
    int start_in_reset;
    bit cover_met;
    process stimulus;
    results = new(MAX_REPORTS);
    glitches = 0;
    armed = 1'b0;
    clock_running = 1'b0;
    edges_since_release = 0;
    last_edge_time = -1;
    last_fall_time = -1;
    upset_in_flight = 1'b0;
    upset_scheduled = 1'b0;
    upsets_planted = 0;
    sweep_points_done = 0;
    random_upsets_dropped = 0;
    cov_reset_move_in_flight = 0;
    foreach (releases_seen[dut]) releases_seen[dut] = 0;
    foreach (ready_releases_seen[dut]) ready_releases_seen[dut] = 0;
    foreach (last_release_time[dut]) last_release_time[dut] = -1;
    foreach (last_ready_time[dut]) last_ready_time[dut] = -1;
    foreach (cov_upsets[dut, phase]) cov_upsets[dut][phase] = 0;
    foreach (cov_random_upsets[dut, phase]) cov_random_upsets[dut][phase] = 0;
    foreach (cov_walk_step[dut, step]) cov_walk_step[dut][step] = 0;
    foreach (cov_upset_to_one[phase]) cov_upset_to_one[phase] = 0;
    foreach (cov_upset_to_zero[phase]) cov_upset_to_zero[phase] = 0;
    foreach (cov_refill_edges[edges]) cov_refill_edges[edges] = 0;
    foreach (failed_upsets[dut, phase]) failed_upsets[dut][phase] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_ec_rst_sync: seed %0d", seed);

    // The synchronizer flops start in their random state. Nothing is
    // specified for an unreset synchronizer, so no clock edge comes before
    // the first assertion: by default reset asserts while the clock is
    // still stopped and the clock starts later; with +start_in_reset the
    // clock runs from time 0 and reset falls before its first edge, and is
    // asserted again between edges.
    if (!$value$plusargs("start_in_reset=%d", start_in_reset)) start_in_reset = 0;
    rst_n_in = 1'b1;
    if (start_in_reset != 0) begin
      clock_running = 1'b1;
      #1;
      rst_n_in = 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
      repeat ($urandom_range(PERIOD - 2, 2)) #1;
      armed = 1'b1;
      rst_n_in = 1'b0;
      #1;
      check_levels("first assertion");
      check_chains("first assertion", 1'b0);
    end else begin
      repeat ($urandom_range(3 * PERIOD, 1)) #1;
      armed = 1'b1;
      rst_n_in = 1'b0;
      #1;
      check_levels("first assertion, clock stopped");
      check_chains("first assertion, clock stopped", 1'b0);
      repeat ($urandom_range(3 * PERIOD, 1)) #1;
      check_levels("clock still stopped");
      clock_running = 1'b1;
    end

    // Random cycles: rst_ni changes and glitches, with random single upsets
    // at random points between the edges.
    for (int cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      int first;
      int second;
      next_edge();
      if (!upset_in_flight && $urandom_range(UPSET_ONE_IN - 1, 0) == 0) begin
        upset_t upset;
        upset = random_upset();
        schedule_upset(upset, 2);
      end
      first  = $urandom_range(PERIOD - 4, 2);
      second = $urandom_range(PERIOD - 2, first + 2);
      case ($urandom_range(
          9, 0
      ))
        0, 1: begin
          if (rst_n_in) drive_at(first, 1'b0);
          else drive_at(first, 1'b1);
        end
        2: begin
          // Low glitch shorter than a cycle.
          glitches++;
          drive_at(first, 1'b0);
          drive_at(second, 1'b1);
        end
        3: begin
          // High glitch while in reset or releasing.
          glitches++;
          drive_at(first, 1'b1);
          drive_at(second, 1'b0);
          if ($urandom_range(1, 0) == 1) drive_at(second + 1, 1'b1);
        end
        default: begin
        end
      endcase
      begin
        int unsigned planted_before;
        planted_before = upsets_planted;
        finish_cycle();
        if (upsets_planted != planted_before) begin
          cov_random_upsets[active_upset.dut][active_phase]++;
        end
      end
    end

    upset_sweep();
    next_edge();

    foreach (releases_seen[dut]) begin
      if (releases_seen[dut] == 0) report($sformatf("STAGES=%0d never released", STAGES_OF[dut]));
      results.checks++;
      if (ready_releases_seen[dut] != releases_seen[dut]) begin
        report($sformatf(
               "STAGES=%0d ready_o rose %0d times, rst_no %0d",
               STAGES_OF[dut],
               ready_releases_seen[dut],
               releases_seen[dut]
               ));
      end
    end
    if (sweep_points_done != SWEEP_POINTS) begin
      report($sformatf("sweep planted %0d of %0d points", sweep_points_done, SWEEP_POINTS));
    end
    if (upset_in_flight) begin
      report($sformatf("run ended with an upset in flight%s", in_flight_note()));
      end_upset();
    end
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      $display("Upsets followed by an error STAGES=%0d: in reset %0d, walk %0d, released %0d",
               STAGES_OF[dut], failed_upsets[dut][PHASE_RESET], failed_upsets[dut][PHASE_WALK],
               failed_upsets[dut][PHASE_RELEASED]);
    end
    cover_met = upset_cover_met();
    $display("COVER releases STAGES=%0d %0d, STAGES=%0d %0d, glitches %0d", STAGES_OF[0],
             releases_seen[0], STAGES_OF[1], releases_seen[1], glitches);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      $display("COVER upsets STAGES=%0d: in reset %0d, walk %0d, released %0d (random %0d/%0d/%0d)",
               STAGES_OF[dut], cov_upsets[dut][PHASE_RESET], cov_upsets[dut][PHASE_WALK],
               cov_upsets[dut][PHASE_RELEASED], cov_random_upsets[dut][PHASE_RESET],
               cov_random_upsets[dut][PHASE_WALK], cov_random_upsets[dut][PHASE_RELEASED]);
    end
    $display("COVER upset walk steps STAGES=%0d: %0d %0d, STAGES=%0d: %0d %0d %0d", STAGES_OF[0],
             cov_walk_step[0][0], cov_walk_step[0][1], STAGES_OF[1], cov_walk_step[1][0],
             cov_walk_step[1][1], cov_walk_step[1][2]);
    $display("COVER upset to 1/to 0: in reset %0d/%0d, walk %0d/%0d, released %0d/%0d",
             cov_upset_to_one[PHASE_RESET], cov_upset_to_zero[PHASE_RESET],
             cov_upset_to_one[PHASE_WALK], cov_upset_to_zero[PHASE_WALK],
             cov_upset_to_one[PHASE_RELEASED], cov_upset_to_zero[PHASE_RELEASED]);
    $display("COVER upset chain matched again after 0/1/2/3 edges: %0d/%0d/%0d/%0d",
             cov_refill_edges[0], cov_refill_edges[1], cov_refill_edges[2], cov_refill_edges[3]);
    $display("COVER upset with rst_ni moving while in flight %0d, random dropped %0d",
             cov_reset_move_in_flight, random_upsets_dropped);
    results.finish($sformatf(
                   ", releases %0d/%0d, glitches %0d, upsets %0d (sweep %0d of %0d), seed %0d",
                   releases_seen[0],
                   releases_seen[1],
                   glitches,
                   upsets_planted,
                   sweep_points_done,
                   SWEEP_POINTS,
                   seed
                   ), cover_met);
  end

endmodule
