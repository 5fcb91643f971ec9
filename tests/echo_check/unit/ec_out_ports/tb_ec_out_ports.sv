// Unit bench of ec_out_ports (default CFG and one with a distinct SAFE_OUT
// per port): checked writes and safe through the commit stage, asynchronous
// reset at random points of the cycle, single-bit upsets of one vote copy
// and of one commit register between edges, every pin and every copy
// checked against a model every cycle.
module tb_ec_out_ports;

  localparam int NUM_DUTS = 2;
  localparam int NUM_COPIES = 3;
  localparam int NOUT = ec_pkg::NOUT;
  localparam int DATA_W = ec_pkg::DATA_W;
  localparam int unsigned DEFAULT_RANDOM_CYCLES = 20000;
  localparam int unsigned MAX_REPORTS = 20;
  // Rising edges at HALF_PERIOD + k * PERIOD; every offset below is from
  // the last rising edge and lies strictly between two edges.
  localparam int HALF_PERIOD = 10;
  localparam int PERIOD = 2 * HALF_PERIOD;
  localparam int POST_EDGE_OFFSET = 1;
  localparam int DRIVE_OFFSET = 2;
  localparam int EVENT_FIRST_OFFSET = 3;
  localparam int EVENT_LAST_OFFSET = PERIOD - 3;
  localparam int PRE_EDGE_OFFSET = PERIOD - 1;

  typedef ec_pkg::out_vec_t [NUM_COPIES-1:0] copies_t;
  // One commit register per copy: safe, we, idx, data, most significant
  // first, as the interface describes the request.
  localparam int COMMIT_W = 2 + ec_pkg::OUT_IDX_W + DATA_W;
  localparam int COMMIT_SAFE_BIT = COMMIT_W - 1;
  localparam int COMMIT_WE_BIT = COMMIT_W - 2;
  typedef logic [NUM_COPIES*COMMIT_W-1:0] commits_t;

  typedef struct {
    bit                           write_enable;
    logic [ec_pkg::OUT_IDX_W-1:0] index;
    ec_pkg::data_t                data;
    bit                           safe;
  } cycle_op_t;

  typedef struct {
    int dut;
    int copy;
    int port;
    int bit_index;
  } upset_t;

  typedef struct {
    int dut;
    int copy;
    int bit_index;  // within the copy's commit register
  } commit_upset_t;

  // SAFE_OUT of the custom configuration, port 0 first: distinct per port,
  // with all-zero, all-one, single-bit and mixed patterns among them.
  localparam ec_pkg::data_t SAFE_DEFAULT[NOUT] = '{default: '0};
  localparam ec_pkg::data_t SAFE_CUSTOM[NOUT] = '{
      16'hA5C3,
      16'h0001,
      16'h8000,
      16'h7FFE,
      16'h5A5A,
      16'hFFFF,
      16'h1234,
      16'h0000
  };

  function automatic ec_pkg::ec_cfg_t cfg_from_table(ec_pkg::data_t safe_table[NOUT]);
    ec_pkg::ec_cfg_t cfg;
    for (int port = 0; port < NOUT; port++) cfg.safe_out[port] = safe_table[port];
    return cfg;
  endfunction

  localparam ec_pkg::ec_cfg_t CFG_CUSTOM = cfg_from_table(SAFE_CUSTOM);

  logic clk;
  logic rst_n;
  logic write_enable;
  logic [ec_pkg::OUT_IDX_W-1:0] port_index;
  ec_pkg::data_t write_data;
  logic safe;
  ec_pkg::out_vec_t out_default;
  ec_pkg::out_vec_t out_custom;
  // Source of the force that plants an upset; released in the same step.
  copies_t upset_value;
  commits_t commit_upset_value;

  ec_out_ports u_dut_default (
      .clk_i (clk),
      .rst_ni(rst_n),
      .we_i  (write_enable),
      .idx_i (port_index),
      .data_i(write_data),
      .safe_i(safe),
      .out_o (out_default)
  );

  ec_out_ports #(
      .CFG(CFG_CUSTOM)
  ) u_dut_custom (
      .clk_i (clk),
      .rst_ni(rst_n),
      .we_i  (write_enable),
      .idx_i (port_index),
      .data_i(write_data),
      .safe_i(safe),
      .out_o (out_custom)
  );

  ec_out_ports_model_pkg::out_ports_model model[NUM_DUTS];

  int unsigned watchdog_limit;
  bit armed;
  longint last_edge_time;
  longint last_fall_time;
  bit upset_in_flight;
  upset_t active_upset;

  // Cover counts.
  int unsigned cov_writes[NOUT];
  int unsigned cov_safe_over_write;
  int unsigned cov_safe_alone;
  int unsigned cov_write_same_value;
  int unsigned cov_ignored_in_reset;
  int unsigned cov_upsets_masked;
  int unsigned cov_upset_copy[NUM_COPIES];
  int unsigned cov_upset_dut[NUM_DUTS];
  int unsigned cov_upset_rise;
  int unsigned cov_upset_fall;
  int unsigned cov_upset_hold;
  int unsigned cov_upset_write_same_port;
  int unsigned cov_upset_write_other_port;
  int unsigned cov_upset_safe;
  int unsigned cov_upset_back_to_back;
  int unsigned cov_resets;
  int unsigned cov_reset_lost_write;
  int unsigned cov_reset_edges[4];
  int unsigned cov_out_changes;
  // Commit-register upsets: planted, and those whose copy took a different
  // value at the next edge (safe, we, idx and data fields).
  int unsigned cov_commit_upsets;
  int unsigned cov_commit_reached;
  int unsigned cov_commit_field[4];

  ec_tb_clock #(
      .HALF_PERIOD(HALF_PERIOD)
  ) u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(watchdog_limit),
      .clk_o           (clk)
  );

  ec_tb_pkg::ec_tb_report results = new(MAX_REPORTS);

  // The error line names the clock edge and time of the failing check.
  function automatic void report(string message);
    results.error($sformatf("edge %0d t=%0t: %s", u_clock.cycle_count, $time, message));
  endfunction

  function automatic ec_pkg::out_vec_t dut_out(int dut);
    return (dut == 0) ? out_default : out_custom;
  endfunction

  function automatic copies_t dut_copies(int dut);
    return (dut == 0) ? u_dut_default.copy_q : u_dut_custom.copy_q;
  endfunction

  function automatic commits_t dut_commits(int dut);
    return (dut == 0) ? u_dut_default.commit_q : u_dut_custom.commit_q;
  endfunction

  function automatic string dut_name(int dut);
    return (dut == 0) ? "default CFG" : "custom CFG";
  endfunction

  // The model steps with blocking assignments in the active region of the
  // edge, before the design's flops update, so a pin change seen in the
  // same time step is compared with the new expected value.
  always @(posedge clk) begin
    last_edge_time = $time;
    if (armed) begin
      if (rst_n !== 1'b1) begin
        if (write_enable || safe) cov_ignored_in_reset++;
      end else if (safe) begin
        if (write_enable) cov_safe_over_write++;
        else cov_safe_alone++;
      end else if (write_enable) begin
        cov_writes[port_index]++;
        if (write_data == model[1].port_value[port_index]) cov_write_same_value++;
      end
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        model[dut].clock_edge(rst_n !== 1'b1, write_enable, port_index, write_data, safe);
      end
    end
  end

  always @(negedge rst_n) begin
    last_fall_time = $time;
    armed = 1'b1;
    for (int dut = 0; dut < NUM_DUTS; dut++) model[dut].reset();
  end

  // A pin may change only at a rising edge or where reset falls, and then
  // only to the expected value: an upset between edges must never show.
  function automatic void check_change(int dut);
    string name;
    ec_pkg::out_vec_t now;
    ec_pkg::out_vec_t expected;
    if (!armed) return;
    name = dut_name(dut);
    now = dut_out(dut);
    expected = model[dut].expected();
    results.checks++;
    cov_out_changes++;
    if ($time != last_edge_time && $time != last_fall_time) begin
      report($sformatf("%s: out_o moved between edges to %h (upset %0b)", name, now, upset_in_flight
             ));
    end
    if (now !== expected) begin
      report($sformatf("%s: out_o changed to %h, expected %h", name, now, expected));
    end
  endfunction

  always @(out_default) check_change(0);
  always @(out_custom) check_change(1);

  task automatic wait_to(int offset);
    longint target;
    target = last_edge_time + longint'(offset);
    while ($time < target) #1;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #POST_EDGE_OFFSET;
  endtask

  // Pins against the model; with check_copies, every copy as well: after
  // an edge all three hold the voted value whatever upset came before.
  function automatic void check_all(string where, bit check_copies);
    if (!armed) return;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      string name;
      ec_pkg::out_vec_t expected;
      copies_t copies;
      name = $sformatf("%s, %s", where, dut_name(dut));
      expected = model[dut].expected();
      results.checks++;
      if (dut_out(dut) !== expected) begin
        report($sformatf("%s: out_o %h, expected %h", name, dut_out(dut), expected));
      end
      if (check_copies) begin
        copies = dut_copies(dut);
        for (int copy = 0; copy < NUM_COPIES; copy++) begin
          results.checks++;
          if (copies[copy] !== expected) begin
            report($sformatf("%s: copy %0d %h, expected %h", name, copy, copies[copy], expected));
          end
        end
      end
    end
  endfunction

  // While an upset is in flight the hit copy differs from the expected
  // value in exactly the flipped bit and the other copies do not differ.
  function automatic void check_upset(string where);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      string name;
      ec_pkg::out_vec_t expected;
      copies_t copies;
      name = $sformatf(
          "%s, %s (upset port %0d bit %0d)",
          where,
          dut_name(
              dut
          ),
          active_upset.port,
          active_upset.bit_index
      );
      expected = model[dut].expected();
      copies = dut_copies(dut);
      for (int copy = 0; copy < NUM_COPIES; copy++) begin
        ec_pkg::out_vec_t mask;
        mask = '0;
        if (dut == active_upset.dut && copy == active_upset.copy) begin
          mask[active_upset.port][active_upset.bit_index] = 1'b1;
        end
        results.checks++;
        if (copies[copy] !== (expected ^ mask)) begin
          report($sformatf("%s: copy %0d %h, expected %h", name, copy, copies[copy], expected ^ mask
                 ));
        end
      end
    end
  endfunction

  function automatic void apply(cycle_op_t op);
    write_enable = op.write_enable;
    port_index = op.index;
    write_data = op.data;
    safe = op.safe;
  endfunction

  // Flips one bit of one copy by forcing the whole copy array to its
  // current value with that bit inverted and releasing it at once: the
  // flop keeps the flipped value until its next clock edge.
  task automatic inject_upset(upset_t upset);
    copies_t copies;
    copies = dut_copies(upset.dut);
    if (copies[upset.copy][upset.port][upset.bit_index]) cov_upset_fall++;
    else cov_upset_rise++;
    copies[upset.copy][upset.port][upset.bit_index] = ~copies[upset.copy][upset.port][upset.bit_index];
    upset_value = copies;
    active_upset = upset;
    upset_in_flight = 1'b1;
    if (upset.dut == 0) begin
      force u_dut_default.copy_q = upset_value;
      release u_dut_default.copy_q;
    end else begin
      force u_dut_custom.copy_q = upset_value;
      release u_dut_custom.copy_q;
    end
  endtask

  function automatic void cover_upset(upset_t upset, cycle_op_t op);
    cov_upset_copy[upset.copy]++;
    cov_upset_dut[upset.dut]++;
    if (op.safe) cov_upset_safe++;
    else if (!op.write_enable) cov_upset_hold++;
    else if (int'(op.index) == upset.port) cov_upset_write_same_port++;
    else cov_upset_write_other_port++;
  endfunction

  // One cycle from just after its opening edge to just after its closing
  // edge, with an optional upset at a random point between the edges.
  task automatic run_cycle(cycle_op_t op, bit do_upset, upset_t upset, bit back_to_back);
    int unsigned errors_before;
    check_all("after the edge", 1'b1);
    wait_to(DRIVE_OFFSET);
    apply(op);
    if (do_upset) begin
      errors_before = results.errors;
      wait_to($urandom_range(EVENT_LAST_OFFSET, EVENT_FIRST_OFFSET));
      inject_upset(upset);
      #1;
      check_all("right after an upset", 1'b0);
      check_upset("right after an upset");
    end
    wait_to(PRE_EDGE_OFFSET);
    check_all("before the edge", !do_upset);
    if (do_upset) check_upset("before the edge");
    next_cycle();
    if (do_upset) begin
      upset_in_flight = 1'b0;
      // Masked: the pins never left the model; repaired: every copy holds
      // the voted value after the one edge.
      check_all("one edge after an upset", 1'b1);
      if (results.errors == errors_before) begin
        cov_upsets_masked++;
        cover_upset(upset, op);
        if (back_to_back) cov_upset_back_to_back++;
      end
    end
  endtask

  function automatic ec_pkg::data_t random_data(logic [ec_pkg::OUT_IDX_W-1:0] port);
    case ($urandom_range(
        9, 0
    ))
      0: return '0;
      1: return '1;
      2: return model[1].port_value[port];
      3: return SAFE_CUSTOM[port];
      4: return ec_pkg::data_t'(1) << $urandom_range(DATA_W - 1, 0);
      default: return ec_pkg::data_t'($urandom);
    endcase
  endfunction

  function automatic cycle_op_t idle_op();
    cycle_op_t op;
    op.write_enable = 1'b0;
    op.index = ec_pkg::OUT_IDX_W'($urandom_range(NOUT - 1, 0));
    op.data = ec_pkg::data_t'($urandom);
    op.safe = 1'b0;
    return op;
  endfunction

  function automatic cycle_op_t write_op(int unsigned port, ec_pkg::data_t data);
    cycle_op_t op;
    op.write_enable = 1'b1;
    op.index = ec_pkg::OUT_IDX_W'(port % NOUT);
    op.data = data;
    op.safe = 1'b0;
    return op;
  endfunction

  // Writes, safe with and without a write, and idle cycles whose index
  // and data carry noise that must be ignored.
  function automatic cycle_op_t random_op();
    cycle_op_t   op;
    int unsigned pick;
    pick = $urandom_range(99, 0);
    op   = idle_op();
    if (pick < 45) begin
      op = write_op($urandom_range(NOUT - 1, 0), '0);
      op.data = random_data(op.index);
    end else if (pick < 50) begin
      op.safe = 1'b1;
    end else if (pick < 55) begin
      op = write_op($urandom_range(NOUT - 1, 0), ec_pkg::data_t'($urandom));
      op.safe = 1'b1;
    end
    return op;
  endfunction

  function automatic upset_t random_upset();
    upset_t upset;
    upset.dut = $urandom_range(NUM_DUTS - 1, 0);
    upset.copy = $urandom_range(NUM_COPIES - 1, 0);
    upset.port = $urandom_range(NOUT - 1, 0);
    upset.bit_index = $urandom_range(DATA_W - 1, 0);
    return upset;
  endfunction

  // Reset values straight from the configured SAFE_OUT tables, port by port.
  function automatic void check_safe_tables();
    for (int port = 0; port < NOUT; port++) begin
      results.checks += 2;
      if (out_default[port] !== SAFE_DEFAULT[port]) begin
        report($sformatf(
               "default CFG port %0d in reset: %h, expected SAFE_OUT %h",
               port,
               out_default[port],
               SAFE_DEFAULT[port]
               ));
      end
      if (out_custom[port] !== SAFE_CUSTOM[port]) begin
        report($sformatf(
               "custom CFG port %0d in reset: %h, expected SAFE_OUT %h",
               port,
               out_custom[port],
               SAFE_CUSTOM[port]
               ));
      end
    end
  endfunction

  // Asserts reset at a random point between edges with first_op applied
  // (its write is lost), holds it over hold_edges edges with random inputs
  // that must be ignored, and releases it between edges. On the first call
  // the state before reset is random and not checked.
  task automatic reset_pulse(cycle_op_t first_op, int unsigned hold_edges);
    check_all("after the edge", 1'b1);
    wait_to(DRIVE_OFFSET);
    apply(first_op);
    wait_to($urandom_range(EVENT_LAST_OFFSET, EVENT_FIRST_OFFSET));
    if (armed && !first_op.safe && first_op.write_enable) cov_reset_lost_write++;
    rst_n = 1'b0;
    #1;
    // Asynchronous: safe one step later with no edge in between; the change
    // monitor has already checked that the pins moved in the reset's step.
    check_all("reset asserted mid-cycle", 1'b1);
    check_safe_tables();
    wait_to(PRE_EDGE_OFFSET);
    check_all("in reset, before the edge", 1'b1);
    for (int unsigned held = 0; held < hold_edges; held++) begin
      next_cycle();
      check_all("held in reset", 1'b1);
      wait_to(DRIVE_OFFSET);
      apply(random_op());
      if (held + 1 < hold_edges) begin
        wait_to(PRE_EDGE_OFFSET);
        check_all("held in reset, before the edge", 1'b1);
      end
    end
    wait_to($urandom_range(EVENT_LAST_OFFSET, EVENT_FIRST_OFFSET));
    rst_n = 1'b1;
    #1;
    check_all("reset released", 1'b1);
    wait_to(PRE_EDGE_OFFSET);
    check_all("reset released, before the edge", 1'b1);
    next_cycle();
    cov_resets++;
    cov_reset_edges[hold_edges]++;
  endtask

  task automatic idle_cycles(int unsigned count);
    upset_t no_upset;
    no_upset = '{default: 0};
    repeat (count) run_cycle(idle_op(), 1'b0, no_upset, 1'b0);
  endtask

  task automatic op_cycle(cycle_op_t op);
    upset_t no_upset;
    no_upset = '{default: 0};
    run_cycle(op, 1'b0, no_upset, 1'b0);
  endtask

  function automatic int commit_field(int bit_index);
    if (bit_index == COMMIT_SAFE_BIT) return 0;
    if (bit_index == COMMIT_WE_BIT) return 1;
    if (bit_index >= DATA_W) return 2;
    return 3;
  endfunction

  // One bit of one copy's commit register flips between two edges. At the
  // next edge that copy takes the corrupted request and may differ from the
  // other two, which hold the expected value, so the vote keeps the pins
  // right; at the edge after, the copy reloads from a clean request and
  // agrees again.
  task automatic run_commit_upset(cycle_op_t op, commit_upset_t upset, cycle_op_t next_op);
    commits_t commits;
    copies_t copies;
    bit differed;
    string where;
    where = $sformatf("commit upset %s copy %0d bit %0d", dut_name(upset.dut), upset.copy,
                      upset.bit_index);
    check_all("after the edge", 1'b1);
    wait_to(DRIVE_OFFSET);
    apply(op);
    wait_to($urandom_range(EVENT_LAST_OFFSET, EVENT_FIRST_OFFSET));
    commits = dut_commits(upset.dut);
    commits[upset.copy*COMMIT_W+upset.bit_index] = ~commits[upset.copy*COMMIT_W+upset.bit_index];
    commit_upset_value = commits;
    upset_in_flight = 1'b1;
    if (upset.dut == 0) begin
      force u_dut_default.commit_q = commit_upset_value;
      release u_dut_default.commit_q;
    end else begin
      force u_dut_custom.commit_q = commit_upset_value;
      release u_dut_custom.commit_q;
    end
    #1;
    results.checks++;
    if (dut_commits(upset.dut) !== commits) report($sformatf("%s: the upset did not take", where));
    cov_commit_upsets++;
    check_all({where, ", right after"}, 1'b1);
    wait_to(PRE_EDGE_OFFSET);
    check_all({where, ", before the edge"}, 1'b1);
    next_cycle();
    upset_in_flight = 1'b0;
    check_all({where, ", one edge later"}, 1'b0);
    copies   = dut_copies(upset.dut);
    differed = 1'b0;
    for (int copy = 0; copy < NUM_COPIES; copy++) begin
      if (copy == upset.copy) begin
        differed = copies[copy] !== model[upset.dut].expected();
      end else begin
        results.checks++;
        if (copies[copy] !== model[upset.dut].expected())
          report($sformatf(
                 "%s, one edge later: copy %0d %h, expected %h",
                 where,
                 copy,
                 copies[copy],
                 model[upset.dut].expected()
                 ));
      end
    end
    if (differed) begin
      cov_commit_reached++;
      cov_commit_field[commit_field(upset.bit_index)]++;
    end
    wait_to(DRIVE_OFFSET);
    apply(next_op);
    wait_to(PRE_EDGE_OFFSET);
    check_all({where, ", before the second edge"}, 1'b0);
    next_cycle();
    check_all({where, ", two edges later"}, 1'b1);
  endtask

  function automatic commit_upset_t random_commit_upset();
    commit_upset_t upset;
    upset.dut = $urandom_range(NUM_DUTS - 1, 0);
    upset.copy = $urandom_range(NUM_COPIES - 1, 0);
    upset.bit_index = $urandom_range(COMMIT_W - 1, 0);
    return upset;
  endfunction

  // Every bit of every commit register of both instances, over a request
  // that is a write and over one that is not.
  task automatic commit_upset_sweep(bit over_write);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int copy = 0; copy < NUM_COPIES; copy++) begin
        for (int bit_index = 0; bit_index < COMMIT_W; bit_index++) begin
          commit_upset_t upset;
          upset = '{dut: dut, copy: copy, bit_index: bit_index};
          if (over_write)
            op_cycle(write_op($urandom_range(NOUT - 1, 0), ec_pkg::data_t'($urandom)));
          else op_cycle(idle_op());
          run_commit_upset(idle_op(), upset, idle_op());
        end
      end
    end
  endtask

  // Every bit of every copy of both instances, each upset in a hold cycle
  // followed by a clean cycle.
  task automatic upset_sweep();
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      for (int copy = 0; copy < NUM_COPIES; copy++) begin
        for (int port = 0; port < NOUT; port++) begin
          for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
            upset_t upset;
            upset = '{dut: dut, copy: copy, port: port, bit_index: bit_index};
            run_cycle(idle_op(), 1'b1, upset, 1'b0);
            idle_cycles(1);
          end
        end
      end
    end
  endtask

  task automatic directed_tests();
    cycle_op_t op;
    // Each port written once: the write lands on its port one edge after
    // the edge closing its cycle (the commit stage) and no other port moves.
    for (int port = 0; port < NOUT; port++) begin
      op_cycle(write_op(port, ec_pkg::data_t'(16'h1111 * (port + 1)) ^ 16'h0F0F));
    end
    // Back-to-back writes to one port, the last of the value it holds.
    op_cycle(write_op(2, 16'hDEAD));
    op_cycle(write_op(2, 16'hBEEF));
    op_cycle(write_op(2, 16'hBEEF));
    // Safe wins over a write in the same cycle, on every port.
    for (int port = 0; port < NOUT; port++) begin
      op_cycle(write_op(port, 16'h6C6C));
      op = write_op(port, 16'h9393);
      op.safe = 1'b1;
      op_cycle(op);
      // A write right after safe lands normally.
      op_cycle(write_op(port, 16'h3C3C));
    end
    // Safe alone while the ports hold other values.
    op = idle_op();
    op.safe = 1'b1;
    op_cycle(op);
    op_cycle(write_op(5, 16'h0000));
    // Reset in a cycle with a write pending: the write is lost.
    reset_pulse(write_op(4, 16'h4444), 1);
    idle_cycles(1);
    // Reset just after a write has landed, held over three edges of writes.
    op_cycle(write_op(7, 16'h7777));
    reset_pulse(idle_op(), 3);
    op_cycle(write_op(0, 16'h0BAD));
  endtask

  task automatic fill_ports(bit complement);
    for (int port = 0; port < NOUT; port++) begin
      ec_pkg::data_t value;
      value = complement ? ~model[1].port_value[port] : ec_pkg::data_t'($urandom);
      op_cycle(write_op(port, value));
    end
  endtask

  initial begin
    int seed;
    int unsigned random_cycles;
    int unsigned upset_percent;
    int unsigned reset_per_mille;
    int back_to_back_upsets;
    bit previous_upset;
    bit previous_commit_upset;
    upset_t last_upset;
    process stimulus;
    armed = 1'b0;
    upset_in_flight = 1'b0;
    last_edge_time = 0;
    last_fall_time = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = DEFAULT_RANDOM_CYCLES;
    if (!$value$plusargs("upset_percent=%d", upset_percent)) upset_percent = 30;
    if (!$value$plusargs("reset_per_mille=%d", reset_per_mille)) reset_per_mille = 5;
    // Upsets in consecutive cycles are off by default: the design's repair
    // assertion samples copy agreement at each edge and takes a fresh upset
    // in the next cycle for a failed repair.
    if (!$value$plusargs("back_to_back_upsets=%d", back_to_back_upsets)) back_to_back_upsets = 0;
    // Directed part, two sweeps of two cycles per bit, the random cycles
    // and up to four cycles a reset, with margin (+watchdog=N overrides it).
    watchdog_limit = 3 * random_cycles + 8 * NUM_DUTS * NUM_COPIES * NOUT * DATA_W +
        8 * NUM_DUTS * NUM_COPIES * COMMIT_W + 1000;
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_ec_out_ports: seed %0d, %0d random cycles, upsets %0d%%, resets %0d per mille",
             seed, random_cycles, upset_percent, reset_per_mille);
    model[0] = new(SAFE_DEFAULT);
    model[1] = new(SAFE_CUSTOM);

    // Random initial state with the clock running, then the first reset
    // mid-cycle.
    rst_n = 1'b1;
    apply(idle_op());
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #POST_EDGE_OFFSET;
    reset_pulse(idle_op(), 2);

    directed_tests();
    fill_ports(1'b0);
    upset_sweep();
    fill_ports(1'b1);
    upset_sweep();
    commit_upset_sweep(1'b1);
    fill_ports(1'b0);
    commit_upset_sweep(1'b0);

    previous_upset = 1'b0;
    previous_commit_upset = 1'b0;
    last_upset = '{default: 0};
    for (int unsigned count = 0; count < random_cycles; count++) begin
      if ($urandom_range(999, 0) < reset_per_mille) begin
        reset_pulse(random_op(), $urandom_range(3, 1));
        previous_upset = 1'b0;
        previous_commit_upset = 1'b0;
      end else begin
        bit do_upset;
        do_upset = (back_to_back_upsets != 0 || !previous_upset) &&
            ($urandom_range(99, 0) < upset_percent);
        // A commit upset shows in its copy at the sample one edge before the
        // next cycle's, so a copy upset right after it would be a double
        // upset for the design's repair assertion: the next cycle has none.
        if (!do_upset && $urandom_range(99, 0) < upset_percent / 3) begin
          run_commit_upset(random_op(), random_commit_upset(), random_op());
          previous_commit_upset = 1'b1;
        end else begin
          upset_t upset;
          if (previous_commit_upset) do_upset = 1'b0;
          // Back to back, the second upset hits another bit: the same bit
          // twice in a row is two upsets of one flop, which the design's
          // per-bit repair assertion takes for a failed repair.
          upset = random_upset();
          while (do_upset && previous_upset && upset == last_upset) upset = random_upset();
          run_cycle(random_op(), do_upset, upset, do_upset && previous_upset);
          if (do_upset) last_upset = upset;
          previous_commit_upset = 1'b0;
        end
        previous_upset = do_upset;
      end
    end
    idle_cycles(1);

    for (int port = 0; port < NOUT; port++) begin
      $display("COVER checked writes to port %0d: %0d", port, cov_writes[port]);
    end
    $display("COVER safe over write %0d, safe alone %0d, write of the held value %0d",
             cov_safe_over_write, cov_safe_alone, cov_write_same_value);
    $display("COVER upsets masked and repaired %0d (copy 0/1/2: %0d/%0d/%0d, %s %0d/%0d)",
             cov_upsets_masked, cov_upset_copy[0], cov_upset_copy[1], cov_upset_copy[2],
             "default/custom CFG", cov_upset_dut[0], cov_upset_dut[1]);
    $display("COVER upsets 0->1 %0d, 1->0 %0d, back to back %0d", cov_upset_rise, cov_upset_fall,
             cov_upset_back_to_back);
    $display(
        "COVER upset during hold %0d, write to its port %0d, write to another port %0d, %s %0d",
        cov_upset_hold, cov_upset_write_same_port, cov_upset_write_other_port, "safe",
        cov_upset_safe);
    $display("COVER resets %0d (held over 1/2/3 edges: %0d/%0d/%0d), pending write lost %0d",
             cov_resets, cov_reset_edges[1], cov_reset_edges[2], cov_reset_edges[3],
             cov_reset_lost_write);
    $display("COVER inputs ignored in reset %0d, out_o changes checked %0d", cov_ignored_in_reset,
             cov_out_changes);
    $display("COVER commit upsets %0d, reached their copy %0d (safe/we/idx/data %0d/%0d/%0d/%0d)",
             cov_commit_upsets, cov_commit_reached, cov_commit_field[0], cov_commit_field[1],
             cov_commit_field[2], cov_commit_field[3]);

    for (int port = 0; port < NOUT; port++) begin
      if (cov_writes[port] == 0) report($sformatf("no write to port %0d", port));
    end
    if (cov_safe_over_write == 0 || cov_safe_alone == 0 || cov_upsets_masked == 0 ||
        cov_upset_hold == 0 || cov_upset_write_same_port == 0 || cov_upset_safe == 0 ||
        cov_resets == 0 || cov_reset_lost_write == 0 || cov_ignored_in_reset == 0 ||
        cov_commit_field[0] == 0 || cov_commit_field[1] == 0 || cov_commit_field[2] == 0 ||
        cov_commit_field[3] == 0) begin
      report("traffic missed a cover point");
    end
    results.finish($sformatf(" over %0d cycles, seed %0d", u_clock.cycle_count, seed));
  end

endmodule
