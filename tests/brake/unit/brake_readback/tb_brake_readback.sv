// Unit bench of brake_readback: the filtered feedback and the readback
// fault compared in every cycle with the model (rules 1, 2, 10) under
// random feedback, switch, chop and stable inputs and settle times (also
// changed while running), two feedback filter lengths side by side, resets
// in operation.
module tb_brake_readback;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DEFAULT_CYCLES = 200_000;
  localparam int unsigned NUM_DUT = 2;
  localparam brake_pkg::brake_cfg_t CFG_A = brake_pkg::BRAKE_CFG_DEFAULT;
  localparam brake_pkg::brake_cfg_t CFG_B = '{
      cmd_filt: 4,
      fb_filt: 5,
      disc_min: 1,
      disc_max: 4096,
      disc_reset: 64,
      settle_min: 7,
      settle_max: 100,
      settle_reset: 32,
      pullin_min: 128,
      pullin_max: 1 << 24,
      pullin_reset: 256,
      step_min: 16,
      step_max: 65535,
      step_reset: 16,
      duty_min: 8,
      duty_max: 24,
      duty_reset: 16,
      tp_period_min: 1024,
      tp_period_max: 1 << 24,
      tp_period_reset: 2048,
      tp_width_min: 5,
      tp_width_max: 64,
      tp_width_reset: 8,
      hb_min: 16,
      hb_max: 1 << 24,
      hb_reset: 4096
  };
  localparam int unsigned FILTS[NUM_DUT] = '{CFG_A.fb_filt, CFG_B.fb_filt};
  // Directed opening (rule 10), SETTLE_TIME 10: a turn-on with the
  // feedback stuck off (fault from c + 10 while on), a turn-on with the
  // feedback following (no fault), and a chop with one stable point (a
  // fault in that cycle only).
  localparam int DIR_SETTLE = 10;
  localparam int DIR_LEN = 280;

  logic clk = 1'b0;
  logic rst_n;
  logic [NUM_DUT-1:0] fb_pin;
  logic [NUM_DUT-1:0] sw;
  logic [NUM_DUT-1:0] chop;
  logic [NUM_DUT-1:0] stable;
  brake_pkg::time_t settle[NUM_DUT];
  logic [NUM_DUT-1:0] fb_filt;
  logic [NUM_DUT-1:0] fault;

  cmn_tb_pkg::cmn_tb_report report = new("tb_brake_readback");
  brake_tb_model_pkg::readback_model models[NUM_DUT];

  always #5 clk = !clk;

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  brake_readback #(
      .CFG(CFG_A)
  ) u_dut_a (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .fb_i    (fb_pin[0]),
      .sw_i    (sw[0]),
      .chop_i  (chop[0]),
      .stable_i(stable[0]),
      .settle_i(settle[0]),
      .fb_o    (fb_filt[0]),
      .fault_o (fault[0])
  );

  brake_readback #(
      .CFG(CFG_B)
  ) u_dut_b (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .fb_i    (fb_pin[1]),
      .sw_i    (sw[1]),
      .chop_i  (chop[1]),
      .stable_i(stable[1]),
      .settle_i(settle[1]),
      .fb_o    (fb_filt[1]),
      .fault_o (fault[1])
  );

  longint unsigned faults_seen;
  longint unsigned faults_in_chop;
  longint unsigned fb_changes;
  longint unsigned resets;
  longint unsigned compared;
  bit fb_prev[NUM_DUT];

  bit dir_fault[NUM_DUT][DIR_LEN];

  function automatic bit dir_sw(int t);
    return (t >= 20 && t <= 80) || (t >= 100 && t <= 160) || (t >= 200 && t <= 260);
  endfunction

  function automatic void check_directed();
    for (int d = 0; d < NUM_DUT; d++) begin
      for (int t = 0; t < DIR_LEN; t++) begin
        bit want;
        want = (t >= 20 + DIR_SETTLE && t <= 80) || t == 240;
        report.check(dir_fault[d][t] == want, $sformatf(
                     "directed cycle %0d filter %0d: fault_o %b, the specification gives %b",
                     t,
                     FILTS[d],
                     dir_fault[d][t],
                     want
                     ));
      end
    end
  endfunction

  task automatic compare(longint unsigned cycle);
    for (int d = 0; d < NUM_DUT; d++) begin
      bit want_fault;
      want_fault = models[d].fault(sw[d], chop[d], stable[d], settle[d]);
      report.checks += 2;
      if (fb_filt[d] !== models[d].fb() || fault[d] !== want_fault) begin
        report.error($sformatf(
                     "cycle %0d filter %0d: fb_o %b fault_o %b, model %b %b (sw %b chop %b stable %b settle %0d age %0d)",
                     cycle,
                     FILTS[d],
                     fb_filt[d],
                     fault[d],
                     models[d].fb(),
                     want_fault,
                     sw[d],
                     chop[d],
                     stable[d],
                     settle[d],
                     models[d].age
                     ));
      end
      if (want_fault) faults_seen++;
      if (want_fault && chop[d]) faults_in_chop++;
      if (cycle < DIR_LEN) dir_fault[d][cycle] = fault[d];
      if (models[d].fb() != fb_prev[d]) fb_changes++;
      fb_prev[d] = models[d].fb();
    end
    compared++;
  endtask

  initial begin
    int seed;
    int unsigned cycles;
    int unsigned reset_left;
    int unsigned sw_left[NUM_DUT];
    int unsigned lag[NUM_DUT];
    bit sw_hist[NUM_DUT][$];
    int unsigned mode[NUM_DUT];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    process::self().srandom(seed);
    $display("tb_brake_readback: seed %0d, %0d cycles", seed, cycles);
    for (int d = 0; d < NUM_DUT; d++) begin
      models[d] = new(FILTS[d]);
      settle[d] = brake_pkg::time_t'($urandom_range(40, 1));
      sw_left[d] = 1;
      lag[d] = 2;
      mode[d] = 0;
      fb_prev[d] = 1'b0;
    end
    faults_seen = 0;
    faults_in_chop = 0;
    fb_changes = 0;
    resets = 0;
    compared = 0;
    fb_pin = '0;
    sw = '0;
    chop = '0;
    stable = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reset_left = 2;
    for (longint unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (rst_n) for (int d = 0; d < NUM_DUT; d++) models[d].step(fb_pin[d], sw[d]);
      #1;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end else if (cycle > DIR_LEN && $urandom_range(4999, 0) == 0) begin
        rst_n = 1'b0;
        resets++;
        reset_left = $urandom_range(3, 1);
      end
      if (!rst_n) foreach (models[d]) models[d].reset();
      // Inputs: a switch with runs of random length, chop phases with
      // stable points, and a feedback that follows the switch after a lag,
      // or is stuck, or is noise.
      if (cycle < DIR_LEN) begin
        for (int d = 0; d < NUM_DUT; d++) begin
          sw[d] = dir_sw(int'(cycle));
          settle[d] = DIR_SETTLE;
          chop[d] = cycle >= 190;
          stable[d] = cycle == 240;
          fb_pin[d] = (cycle >= 95 && cycle < 190) ? sw[d] : 1'b0;
        end
      end else
        for (int d = 0; d < NUM_DUT; d++) begin
          if (--sw_left[d] == 0) begin
            sw[d] = !sw[d];
            sw_left[d] = $urandom_range(120, 1);
            if ($urandom_range(9, 0) == 0) begin
              mode[d] = $urandom_range(3, 0);
              lag[d]  = $urandom_range(FILTS[d] + 6, 0);
              chop[d] = $urandom_range(1, 0);
            end
            if ($urandom_range(19, 0) == 0) settle[d] = brake_pkg::time_t'($urandom_range(40, 1));
          end
          stable[d] = chop[d] && (sw_left[d] == 1 || $urandom_range(29, 0) == 0);
          sw_hist[d].push_front(sw[d]);
          if (sw_hist[d].size() > 32) void'(sw_hist[d].pop_back());
          case (mode[d])
            0: fb_pin[d] = (lag[d] < sw_hist[d].size()) ? sw_hist[d][lag[d]] : 1'b0;
            1: fb_pin[d] = 1'b0;
            2: fb_pin[d] = 1'b1;
            default: fb_pin[d] = 1'($urandom_range(1, 0));
          endcase
        end
      @(negedge clk);
      compare(cycle);
    end
    check_directed();
    $display("faults %0d (in the chop %0d), filtered feedback changes %0d, resets %0d",
             faults_seen, faults_in_chop, fb_changes, resets);
    report.finish($sformatf(", %0d cycles compared", compared),
                  faults_seen > 0 && faults_in_chop > 0 && fb_changes > 0 && resets > 0);
  end

endmodule
