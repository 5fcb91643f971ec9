// Unit bench of qei_decoder: every transition of {A, B} (one line, both
// lines, none) in every mode code including the reserved ones, enable
// toggled at random, reset in operation; outputs compared every cycle.
module tb_qei_decoder;

  localparam logic [1:0] IDLE_AB = 2'b00;
  // Second instance: A idles high (IDLE_AB bit 0 is A, bit 1 B).
  localparam logic [1:0] IDLE_AB_HIGH_A = 2'b01;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned NUM_MODES = 8;

  logic clk;
  logic rst_n;
  logic a_in;
  logic b_in;
  logic [2:0] mode;
  logic enable;
  logic count_up;
  logic count_dn;
  logic phase_err;

  qei_decoder #(
      .IDLE_AB(IDLE_AB)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .a_i        (a_in),
      .b_i        (b_in),
      .mode_i     (mode),
      .enable_i   (enable),
      .count_up_o (count_up),
      .count_dn_o (count_dn),
      .phase_err_o(phase_err)
  );

  logic count_up_h;
  logic count_dn_h;
  logic phase_err_h;

  qei_decoder #(
      .IDLE_AB(IDLE_AB_HIGH_A)
  ) dut_high_a (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .a_i        (a_in),
      .b_i        (b_in),
      .mode_i     (mode),
      .enable_i   (enable),
      .count_up_o (count_up_h),
      .count_dn_o (count_dn_h),
      .phase_err_o(phase_err_h)
  );

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    $assertoff(0, dut);
    $assertoff(0, dut_high_a);
    @(posedge clk);
    #1;
    // +dut_assertions_off: the bench's own checks alone (used to measure
    // the bench against deliberate test bugs).
    if (!$test$plusargs("dut_assertions_off")) begin
      $asserton(0, dut);
      $asserton(0, dut_high_a);
    end
  end

  cmn_tb_pkg::cmn_tb_report report;
  qei_tb_model_pkg::qei_decoder_model model;
  qei_tb_model_pkg::qei_decoder_model model_high_a;

  // Transitions seen per mode: [mode][prev {A,B}][new {A,B}] with enable.
  longint unsigned seen[NUM_MODES][4][4];
  longint unsigned cycles;
  longint unsigned resets;

  initial begin
    int unsigned seed;
    int unsigned num_cycles;
    int unsigned missing;
    bit [1:0] prev_ab;
    report = new("qei_decoder");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 100000;
    void'($urandom(seed));
    model = new(IDLE_AB);
    // The model's idle value is {A, B}.
    model_high_a = new({IDLE_AB_HIGH_A[0], IDLE_AB_HIGH_A[1]});
    foreach (seen[m, p, n]) seen[m][p][n] = 0;
    cycles = 0;
    resets = 0;
    rst_n = 1'b0;
    {a_in, b_in} = IDLE_AB;
    mode = 3'd0;
    enable = 1'b0;
    prev_ab = IDLE_AB;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycles < longint'(num_cycles)) begin
      // Inputs of the cycle: mostly single-line steps, some holds, some
      // both-line changes; mode and enable change now and then.
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: a_in = ~a_in;
        3, 4, 5: b_in = ~b_in;
        6: begin
          a_in = ~a_in;
          b_in = ~b_in;
        end
        default: ;
      endcase
      if ($urandom_range(0, 199) == 0) mode = 3'($urandom_range(0, NUM_MODES - 1));
      if ($urandom_range(0, 99) == 0) enable = ~enable;
      else if ($urandom_range(0, 9) == 0) enable = 1'b1;
      if ($urandom_range(0, 9999) == 0) begin
        rst_n = 1'b0;
        resets++;
        model.reset();
        model_high_a.reset();
        #2;
      end else begin
        rst_n = 1'b1;
      end
      @(posedge clk);
      cycles++;
      report.check_equal($sformatf("cycle %0d count_up", cycles), 64'(count_up), 64'(model.up));
      report.check_equal($sformatf("cycle %0d count_dn", cycles), 64'(count_dn), 64'(model.dn));
      report.check_equal($sformatf("cycle %0d phase_err", cycles), 64'(phase_err), 64'(model.perr));
      report.check_equal($sformatf("cycle %0d count_up (A idle high)", cycles), 64'(count_up_h),
                         64'(model_high_a.up));
      report.check_equal($sformatf("cycle %0d count_dn (A idle high)", cycles), 64'(count_dn_h),
                         64'(model_high_a.dn));
      report.check_equal($sformatf("cycle %0d phase_err (A idle high)", cycles), 64'(phase_err_h),
                         64'(model_high_a.perr));
      report.check(32'(count_up) + 32'(count_dn) + 32'(phase_err) <= 1, $sformatf(
                   "cycle %0d: more than one decoder output high", cycles));
      if (rst_n) begin
        if (enable) seen[mode][model.prev_ab][{a_in, b_in}]++;
        model.step(a_in, b_in, mode, enable);
        model_high_a.step(a_in, b_in, mode, enable);
      end else begin
        model.reset();
        model_high_a.reset();
      end
      @(negedge clk);
    end
    // Every mode must have met every transition with the decoder enabled.
    missing = 0;
    foreach (seen[m, p, n]) if (seen[m][p][n] == 0) missing++;
    report.finish($sformatf(
                  ", %0d cycles, %0d resets in operation, %0d of %0d transitions unseen",
                  cycles,
                  resets,
                  missing,
                  NUM_MODES * 16
                  ), missing == 0);
  end

endmodule
