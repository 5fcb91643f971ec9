// Unit bench of pwm_timebase against the time-base model on every cycle:
// random configurations changed at random cycles (mode, prescaler, lock,
// immediate period, phase load), period writes, sync pulses on the pin and
// by software, resets in operation, and directed corners (period 0 in both
// modes, a phase load above the period, the largest prescaler).
module tb_pwm_timebase;

  localparam int unsigned HALF_PERIOD = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DEFAULT_CYCLES = 300_000;

  logic clk = 1'b0;
  logic rst_n;
  pwm_model_pkg::tb_in_t in;

  pwm_pkg::cnt_t cnt;
  pwm_pkg::dir_e dir;
  pwm_pkg::cnt_t prd;
  pwm_pkg::cnt_t prd_shadow;
  pwm_pkg::tb_evt_t evt;
  logic sync_out;

  cmn_tb_pkg::cmn_tb_report report = new("tb_pwm_timebase");
  pwm_model_pkg::timebase_model model = new();

  always #(HALF_PERIOD) clk = !clk;

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  pwm_timebase u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .en_i        (in.en),
      .mode_i      (pwm_pkg::cnt_mode_e'(in.updown)),
      .lock_i      (in.lock),
      .prd_imm_i   (in.prd_imm),
      .phsen_i     (in.phsen),
      .phsdir_i    (pwm_pkg::dir_e'(in.phsdir)),
      .synco_sel_i (pwm_pkg::synco_sel_e'(in.synco_sel)),
      .prescale_i  (in.prescale),
      .phase_i     (in.phase),
      .prd_we_i    (in.prd_we),
      .prd_wdata_i (in.prd_wdata),
      .sync_async_i(in.sync_pin),
      .swsync_i    (in.swsync),
      .cmpb0_evt_i (in.cmpb0),
      .cnt_o       (cnt),
      .dir_o       (dir),
      .prd_o       (prd),
      .prd_shadow_o(prd_shadow),
      .evt_o       (evt),
      .sync_o      (sync_out)
  );

  // Coverage of the run: each must be reached or the run fails.
  int unsigned zero_events, period_events, phase_loads, loads_above_period;
  int unsigned zero_period_together, down_steps, locked_zero_with_change;
  int unsigned prescaled_entries, sync_outs, compared_cycles, mismatch_cycles;
  int unsigned resets_in_operation;

  // A value near the period, the usual place of corners.
  function automatic pwm_pkg::cnt_t near(pwm_pkg::cnt_t base);
    case ($urandom_range(
        4, 0
    ))
      0: return base;
      1: return base + 16'd1;
      2: return base - 16'd1;
      3: return 16'($urandom_range(int'(base) + 3, 0));
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic pwm_pkg::cnt_t pick_period();
    case ($urandom_range(
        9, 0
    ))
      0: return 16'd0;
      1: return 16'd1;
      2: return 16'hFFFF;
      3: return 16'($urandom);
      default: return 16'($urandom_range(24, 2));
    endcase
  endfunction

  // A new configuration; some fields keep their value.
  function automatic void new_config();
    in.en = ($urandom_range(7, 0) != 0);
    if ($urandom_range(2, 0) == 0) in.updown = 1'($urandom_range(1, 0));
    in.lock = ($urandom_range(5, 0) == 0);
    in.prd_imm = ($urandom_range(4, 0) == 0);
    in.phsen = ($urandom_range(2, 0) == 0);
    in.phsdir = 1'($urandom_range(1, 0));
    in.synco_sel = 2'($urandom_range(3, 0));
    case ($urandom_range(
        9, 0
    ))
      0: in.prescale = 8'hFF;
      1, 2: in.prescale = 8'($urandom);
      3, 4, 5: in.prescale = 8'($urandom_range(3, 1));
      default: in.prescale = 8'd0;
    endcase
    in.phase = near(model.shadow);
  endfunction

  task automatic compare_cycle(int unsigned cycle);
    bit bad;
    report.checks += 6;
    bad = cnt !== model.cnt || dir !== pwm_pkg::dir_e'(model.dir) || prd !== model.prd
        || prd_shadow !== model.shadow || sync_out !== model.sync_o
        || evt !== {model.entry, model.zero, model.period};
    if (bad) begin
      report.error($sformatf(
                   "cycle %0d: cnt %0d dir %0d prd %0d shadow %0d evt %b sync_o %b; model cnt %0d dir %0d prd %0d shadow %0d evt %b%b%b sync_o %b",
                   cycle,
                   cnt,
                   dir,
                   prd,
                   prd_shadow,
                   evt,
                   sync_out,
                   model.cnt,
                   model.dir,
                   model.prd,
                   model.shadow,
                   model.entry,
                   model.zero,
                   model.period,
                   model.sync_o
                   ));
      mismatch_cycles++;
    end
    compared_cycles++;
  endtask

  initial begin
    int seed;
    int unsigned cycles;
    int unsigned config_left, reset_left, sync_left;
    process stimulus;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_pwm_timebase: seed %0d, %0d cycles", seed, cycles);
    {zero_events, period_events, phase_loads, loads_above_period} = '0;
    {zero_period_together, down_steps, locked_zero_with_change} = '0;
    {prescaled_entries, sync_outs, compared_cycles, mismatch_cycles} = '0;
    resets_in_operation = 0;

    // Random inputs through the first reset.
    // A falling reset edge at time 1: the asynchronous reset acts before
    // the first clock edge, whatever the random initial state.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    in = '{default: 0};
    in.sync_pin = 1'($urandom_range(1, 0));
    new_config();
    config_left = 0;
    reset_left  = 3;
    sync_left   = 50;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (rst_n) model.step(in);
      #1;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) rst_n = 1'b1;
      end else if (cycle > 10 && $urandom_range(4999, 0) == 0) begin
        rst_n = 1'b0;
        resets_in_operation++;
        reset_left = $urandom_range(3, 1);
      end
      if (!rst_n) model.reset();
      // Directed corners in fixed windows of every run, random elsewhere.
      if (cycle == 2000) begin
        in = '{default: 0};
        in.en = 1'b1;
        in.prd_imm = 1'b1;
        in.prd_we = 1'b1;
        in.prd_wdata = 16'd0;
        config_left = 300;  // period 0 in up mode
      end else if (cycle == 2300) begin
        in.updown   = 1'b1;
        config_left = 300;  // period 0 in up-down mode
      end else if (cycle == 2600) begin
        in.prd_wdata = 16'd6;
        in.phsen = 1'b1;
        in.phase = 16'd40;
        in.swsync = 1'b1;
        config_left = 200;  // phase load above the period, up-down
      end else if (cycle == 2800) begin
        in.updown   = 1'b0;
        in.swsync   = 1'b1;
        config_left = 200;  // phase load above the period, up
      end else if (cycle == 3000) begin
        in.prescale = 8'hFF;
        in.phsen = 1'b0;
        config_left = 1600;  // the largest prescaler
      end else begin
        in.prd_we = 1'b0;
        in.swsync = 1'b0;
        if (config_left == 0) begin
          new_config();
          config_left = $urandom_range(800, 20);
        end
        config_left--;
        if ($urandom_range(40, 0) == 0) begin
          in.prd_we = 1'b1;
          in.prd_wdata = pick_period();
        end
        if ($urandom_range(60, 0) == 0) in.swsync = 1'b1;
        if ($urandom_range(30, 0) == 0) in.phase = near(model.prd);
        in.cmpb0 = ($urandom_range(15, 0) == 0);
        if (--sync_left == 0) begin
          in.sync_pin = !in.sync_pin;
          sync_left   = $urandom_range(80, 1);
        end
      end
      model.eval(in);
      @(negedge clk);
      compare_cycle(cycle);
      if (rst_n) begin
        if (model.zero) zero_events++;
        if (model.period) period_events++;
        if (model.zero && model.period) zero_period_together++;
        if (model.sync_evt && in.phsen) begin
          phase_loads++;
          if (in.phase > model.prd) loads_above_period++;
        end
        if (model.entry && model.dir == pwm_model_pkg::DOWN) down_steps++;
        if (model.zero && in.lock && model.shadow != model.prd) locked_zero_with_change++;
        if (model.entry && in.prescale != 0) prescaled_entries++;
        if (model.sync_o) sync_outs++;
      end
    end

    $display("zero %0d, period %0d, both %0d, phase loads %0d (above period %0d), down %0d",
             zero_events, period_events, zero_period_together, phase_loads, loads_above_period,
             down_steps);
    $display("locked zero with a pending period %0d, prescaled entries %0d, sync_o %0d, resets %0d",
             locked_zero_with_change, prescaled_entries, sync_outs, resets_in_operation);
    report.target($sformatf(
                  "pwm time base equal to the model: %0d of %0d cycles (make test, pwm_timebase)",
                  compared_cycles - mismatch_cycles,
                  compared_cycles
                  ));
    report.finish($sformatf(", %0d cycles", compared_cycles),
                  zero_events > 0 && period_events > 0 && zero_period_together > 0
                  && phase_loads > 0 && loads_above_period > 0 && down_steps > 0
                  && locked_zero_with_change > 0 && prescaled_entries > 0 && sync_outs > 0
                  && resets_in_operation > 0);
  end

endmodule
