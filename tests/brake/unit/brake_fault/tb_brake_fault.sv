// Unit bench of brake_fault: kill, the two latches, the detections and the
// cause record compared in every cycle with the model (rules 13 to 15)
// under sparse random detections (with the ignored por and latch bits set
// at random), clears with each view at engage or not (one latch cleared
// alone gives the latch detection), resets in operation.
module tb_brake_fault;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DEFAULT_CYCLES = 200_000;
  // Directed opening (rules 13 to 15): clear from reset, a detection, a
  // second one (cause kept), a clear, a clear with one view at engage (the
  // latch detection), a clear in a detection cycle (the detection wins),
  // the ignored por input bit.
  localparam int DIR_LEN = 40;

  logic clk = 1'b0;
  logic rst_n;
  brake_pkg::cause_t det_in;
  logic clear;
  logic [1:0] engage;
  logic [1:0] kill;
  logic [1:0] latch;
  brake_pkg::cause_t det_out;
  brake_pkg::cause_t cause;

  cmn_tb_pkg::cmn_tb_report report = new("tb_brake_fault");
  brake_tb_model_pkg::fault_model model;

  always #5 clk = !clk;

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  brake_fault u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .det_i   (det_in),
      .clear_i (clear),
      .engage_i(engage),
      .kill_o  (kill),
      .latch_o (latch),
      .det_o   (det_out),
      .cause_o (cause)
  );

  longint unsigned clears_done;
  longint unsigned latch_mismatches;
  longint unsigned cause_updates;
  longint unsigned clear_with_det;
  longint unsigned resets;
  longint unsigned compared;

  logic [1:0] dir_kill[DIR_LEN];
  logic [1:0] dir_latch[DIR_LEN];
  brake_pkg::cause_t dir_det[DIR_LEN];
  brake_pkg::cause_t dir_cause[DIR_LEN];

  function automatic void directed_inputs(int t);
    det_in = '0;
    clear  = 1'b0;
    engage = 2'b11;
    case (t)
      5: clear = 1'b1;
      10: det_in = brake_pkg::cause_t'(10'h008);
      15: det_in = brake_pkg::cause_t'(10'h080);
      20: clear = 1'b1;
      23: det_in = brake_pkg::cause_t'(10'h040);
      25: begin
        clear  = 1'b1;
        engage = 2'b01;
      end
      30: begin
        clear  = 1'b1;
        det_in = brake_pkg::cause_t'(10'h002);
      end
      33: det_in = brake_pkg::cause_t'(10'h001);
      default: ;
    endcase
  endfunction

  function automatic void expect_at(int t, logic [1:0] want_latch, logic [9:0] want_cause,
                                    logic [9:0] want_det, logic [1:0] want_kill);
    report.check(
        dir_latch[t] === want_latch && dir_cause[t] === want_cause &&
                     dir_det[t] === want_det && dir_kill[t] === want_kill,
        $sformatf(
        "directed cycle %0d: latch %b cause %03h det %03h kill %b, the specification gives %b %03h %03h %b",
        t,
        dir_latch[t],
        dir_cause[t],
        dir_det[t],
        dir_kill[t],
        want_latch,
        want_cause,
        want_det,
        want_kill
        ));
  endfunction

  function automatic void check_directed();
    expect_at(4, 2'b11, 10'h001, 10'h000, 2'b11);
    expect_at(6, 2'b00, 10'h000, 10'h000, 2'b00);
    expect_at(10, 2'b00, 10'h000, 10'h008, 2'b11);
    expect_at(11, 2'b11, 10'h008, 10'h000, 2'b11);
    expect_at(16, 2'b11, 10'h008, 10'h000, 2'b11);
    expect_at(21, 2'b00, 10'h000, 10'h000, 2'b00);
    expect_at(24, 2'b11, 10'h040, 10'h000, 2'b11);
    expect_at(26, 2'b10, 10'h000, 10'h200, 2'b11);
    expect_at(27, 2'b11, 10'h200, 10'h000, 2'b11);
    expect_at(31, 2'b11, 10'h002, 10'h000, 2'b11);
    expect_at(33, 2'b11, 10'h002, 10'h000, 2'b11);
  endfunction

  task automatic compare(longint unsigned cycle);
    brake_tb_model_pkg::cause_vec_t want_det;
    logic [1:0] want_kill;
    want_det = model.det(brake_tb_model_pkg::cause_vec_t'(det_in));
    want_kill = {
      model.kill(1, brake_tb_model_pkg::cause_vec_t'(det_in)),
      model.kill(0, brake_tb_model_pkg::cause_vec_t'(det_in))
    };
    report.checks += 4;
    if (kill !== want_kill || latch !== {model.latch[1], model.latch[0]} ||
        det_out !== want_det || cause !== model.cause) begin
      report.error($sformatf(
                   "cycle %0d: kill %b latch %b det %03h cause %03h, model %b %b%b %03h %03h (det_i %03h clear %b engage %b)",
                   cycle,
                   kill,
                   latch,
                   det_out,
                   cause,
                   want_kill,
                   model.latch[1],
                   model.latch[0],
                   want_det,
                   model.cause,
                   det_in,
                   clear,
                   engage
                   ));
    end
    if (cycle < DIR_LEN) begin
      dir_kill[cycle]  = kill;
      dir_latch[cycle] = latch;
      dir_det[cycle]   = det_out;
      dir_cause[cycle] = cause;
    end
    if (want_det[brake_tb_model_pkg::C_LATCH]) latch_mismatches++;
    if (clear && (|want_det)) clear_with_det++;
    compared++;
  endtask

  initial begin
    int seed;
    int unsigned cycles;
    int unsigned reset_left;
    brake_tb_model_pkg::cause_vec_t cause_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    process::self().srandom(seed);
    $display("tb_brake_fault: seed %0d, %0d cycles", seed, cycles);
    model = new();
    clears_done = 0;
    latch_mismatches = 0;
    cause_updates = 0;
    clear_with_det = 0;
    resets = 0;
    compared = 0;
    det_in = '0;
    clear = 1'b0;
    engage = 2'b11;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reset_left = 2;
    for (longint unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (rst_n) begin
        cause_before = model.cause;
        model.step(brake_tb_model_pkg::cause_vec_t'(det_in), clear, engage[0], engage[1]);
        if (model.cause != cause_before) cause_updates++;
        if (clear && (engage != 2'b00)) clears_done++;
      end
      #1;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end else if (cycle > DIR_LEN && $urandom_range(2999, 0) == 0) begin
        rst_n = 1'b0;
        resets++;
        reset_left = $urandom_range(3, 1);
      end
      if (!rst_n) model.reset();
      if (cycle < DIR_LEN) begin
        directed_inputs(int'(cycle));
        @(negedge clk);
        compare(cycle);
        continue;
      end
      // Detections: mostly none, single bits, sometimes several; the por
      // and latch input bits at random (they are ignored).
      case ($urandom_range(
          19, 0
      ))
        0: det_in = brake_pkg::cause_t'(10'h1 << $urandom_range(9, 0));
        1: det_in = brake_pkg::cause_t'($urandom_range(1023, 0));
        2: det_in = brake_pkg::cause_t'(10'h201 & $urandom_range(1023, 0));
        default: det_in = '0;
      endcase
      if ($urandom_range(3, 0) != 0) det_in = '0;
      clear = ($urandom_range(9, 0) == 0);
      if ($urandom_range(7, 0) == 0) engage = 2'($urandom_range(3, 0));
      @(negedge clk);
      compare(cycle);
    end
    check_directed();
    $display(
        "clears %0d, latch detections %0d, cause changes %0d, clears with a detection %0d, resets %0d",
        clears_done, latch_mismatches, cause_updates, clear_with_det, resets);
    report.finish($sformatf(", %0d cycles compared", compared),
                  clears_done > 0 && latch_mismatches > 0 && cause_updates > 0 &&
                      clear_with_det > 0 && resets > 0);
  end

endmodule
