// Unit bench of ec_rst_sync (default STAGES and STAGES = 3): asynchronous
// assert in the same time step, with or without a running clock, release
// exactly STAGES clock edges after rst_ni rises, low and high glitches at
// random points of the cycle.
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

  logic clk;
  logic rst_n_in;
  logic rst_n_out[NUM_DUTS];

  int unsigned releases_seen[NUM_DUTS];
  int unsigned glitches;
  bit armed;
  // The clock is held low until the stimulus lets it run.
  bit clock_running;
  // Model: rising edges seen since rst_ni last rose (saturating).
  int edges_since_release;
  longint last_edge_time;
  longint last_fall_time;

  ec_rst_sync u_dut_default (
      .clk_i (clk),
      .rst_ni(rst_n_in),
      .rst_no(rst_n_out[0])
  );

  ec_rst_sync #(
      .STAGES(STAGES_LONG)
  ) u_dut_long (
      .clk_i (clk),
      .rst_ni(rst_n_in),
      .rst_no(rst_n_out[1])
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

  // Every transition of an output is checked where it happens: a rise only
  // at a clock edge, with rst_ni high, at exactly the STAGES-th edge; a fall
  // only in the time step where rst_ni fell.
  for (genvar dut = 0; dut < NUM_DUTS; dut++) begin : g_monitor
    always @(posedge rst_n_out[dut]) begin
      if (armed) begin
        results.checks++;
        releases_seen[dut]++;
        if ($time != last_edge_time || rst_n_in !== 1'b1 || edges_since_release != STAGES_OF[dut])
        begin
          report($sformatf(
                 "STAGES=%0d rst_no rose off its edge (edges since release %0d)",
                 STAGES_OF[dut],
                 edges_since_release
                 ));
        end
      end
    end
    always @(negedge rst_n_out[dut]) begin
      if (armed) begin
        results.checks++;
        if ($time != last_fall_time) begin
          report($sformatf("STAGES=%0d rst_no fell without rst_ni falling", STAGES_OF[dut]));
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
               "STAGES=%0d %s: rst_no %b, expected %b (rst_ni %b, edges %0d)",
               STAGES_OF[dut],
               where,
               rst_n_out[dut],
               expected,
               rst_n_in,
               edges_since_release
               ));
      end
    end
  endtask

  // Changes rst_ni at an offset inside the cycle (never on an edge) and
  // checks the outputs one time unit later, still before the next edge.
  task automatic drive_at(int offset, logic value, ref int used);
    repeat (offset - used) #1;
    used = offset;
    rst_n_in = value;
    #1;
    used++;
    check_levels(value ? "after rst_ni rose" : "after rst_ni fell");
  endtask

  initial begin
    int seed;
    int start_in_reset;
    process stimulus;
    results = new(MAX_REPORTS);
    glitches = 0;
    armed = 1'b0;
    clock_running = 1'b0;
    edges_since_release = 0;
    last_edge_time = -1;
    last_fall_time = -1;
    foreach (releases_seen[dut]) releases_seen[dut] = 0;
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
    end else begin
      repeat ($urandom_range(3 * PERIOD, 1)) #1;
      armed = 1'b1;
      rst_n_in = 1'b0;
      #1;
      check_levels("first assertion, clock stopped");
      repeat ($urandom_range(3 * PERIOD, 1)) #1;
      check_levels("clock still stopped");
      clock_running = 1'b1;
    end

    for (int cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      int used;
      int first;
      int second;
      @(posedge clk);
      #1;
      used = 1;
      check_levels("after the edge");
      first  = $urandom_range(PERIOD - 4, 2);
      second = $urandom_range(PERIOD - 2, first + 2);
      case ($urandom_range(
          9, 0
      ))
        0, 1: begin
          if (rst_n_in) drive_at(first, 1'b0, used);
          else drive_at(first, 1'b1, used);
        end
        2: begin
          // Low glitch shorter than a cycle.
          glitches++;
          drive_at(first, 1'b0, used);
          drive_at(second, 1'b1, used);
        end
        3: begin
          // High glitch while in reset or releasing.
          glitches++;
          drive_at(first, 1'b1, used);
          drive_at(second, 1'b0, used);
          if ($urandom_range(1, 0) == 1) drive_at(second + 1, 1'b1, used);
        end
        default: begin
        end
      endcase
    end

    foreach (releases_seen[dut]) begin
      if (releases_seen[dut] == 0) report($sformatf("STAGES=%0d never released", STAGES_OF[dut]));
    end
    $display("COVER releases STAGES=%0d %0d, STAGES=%0d %0d, glitches %0d", STAGES_OF[0],
             releases_seen[0], STAGES_OF[1], releases_seen[1], glitches);
    results.finish($sformatf(
                   ", releases %0d/%0d, glitches %0d, seed %0d",
                   releases_seen[0],
                   releases_seen[1],
                   glitches,
                   seed
                   ));
  end

endmodule
