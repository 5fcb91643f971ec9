// Unit bench of snslink_timing: random SCK_DIV, CS times, CPOL, CPHA and
// period counts (1 to 320), starts in IDLE, in the last GAP cycle and while
// not ready, period counts lowered in mid-frame, resets in operation; every
// output compared with the timing model in every cycle.
module tb_snslink_timing;

  import snslink_tb_model_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 5_000_000;

  logic clk;
  logic rst_n;
  logic start;
  logic cpol;
  logic cpha;
  snslink_pkg::div_t sck_div;
  snslink_pkg::cs_time_t setup;
  snslink_pkg::cs_time_t hold;
  snslink_pkg::cs_time_t gap;
  snslink_pkg::per_t periods;
  logic sck;
  logic cs_n;
  logic sample;
  logic tx_next;
  logic tx_clear;
  logic ready;

  snslink_timing dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .start_i   (start),
      .cpol_i    (cpol),
      .cpha_i    (cpha),
      .sck_div_i (sck_div),
      .setup_i   (setup),
      .hold_i    (hold),
      .gap_i     (gap),
      .periods_i (periods),
      .sck_o     (sck),
      .cs_no     (cs_n),
      .sample_o  (sample),
      .tx_next_o (tx_next),
      .tx_clear_o(tx_clear),
      .ready_o   (ready)
  );

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    $assertoff(0, dut);
    @(posedge clk);
    #1;
    if (!$test$plusargs("dut_assertions_off")) $asserton(0, dut);
  end

  cmn_tb_pkg::cmn_tb_report report = new("tb_snslink_timing");
  timing_model model = new();
  timing_in_t tin;

  longint unsigned cycles;
  longint unsigned compared;
  longint unsigned mismatch_cycles;
  longint unsigned frames;
  longint unsigned starts_idle;
  longint unsigned starts_last_gap;
  longint unsigned starts_not_ready;
  longint unsigned lowered_before;
  longint unsigned lowered_after;
  longint unsigned resets;
  longint unsigned resets_cpol_high;
  int unsigned max_periods;
  bit seen_h2;
  bit seen_div255;

  // One cycle: inputs driven after the edge, every output compared in the
  // middle of the cycle with the model, then the edge.
  task automatic cycle(input bit start_now);
    bit bad;
    start = start_now;
    tin.start = start_now;
    tin.cpol = cpol;
    tin.cpha = cpha;
    tin.half = int'(sck_div) + 2;
    tin.setup = int'(setup) + 1;
    tin.hold = int'(hold) + 1;
    tin.gap = int'(gap) + 1;
    tin.periods = int'(periods);
    #4;
    model.eval(tin);
    if (start_now && !model.ready) starts_not_ready++;
    if (model.accept && model.state == ST_IDLE) starts_idle++;
    if (model.accept && model.state == ST_GAP) starts_last_gap++;
    if (model.accept) frames++;
    if (rst_n) begin
      bad = sck !== model.sck || cs_n !== model.cs_n || sample !== model.sample ||
          tx_next !== model.tx_next || tx_clear !== model.tx_clear || ready !== model.ready;
      report.checks += 6;
      compared++;
      if (bad) begin
        mismatch_cycles++;
        report.error($sformatf(
                     "cycle %0d: sck %b cs_n %b sample %b tx_next %b tx_clear %b ready %b; model %b %b %b %b %b %b (state %0d cnt %0d j %0d P %0d)",
                     cycles,
                     sck,
                     cs_n,
                     sample,
                     tx_next,
                     tx_clear,
                     ready,
                     model.sck,
                     model.cs_n,
                     model.sample,
                     model.tx_next,
                     model.tx_clear,
                     model.ready,
                     model.state,
                     model.cnt,
                     model.period_idx,
                     periods
                     ));
      end
    end
    @(posedge clk);
    #1;
    cycles++;
    if (rst_n) model.step(tin);
  endtask

  task automatic new_settings();
    case ($urandom_range(
        0, 5
    ))
      0: sck_div = 8'd0;
      1: sck_div = 8'd1;
      2: sck_div = 8'd255;
      default: sck_div = 8'($urandom_range(0, 12));
    endcase
    setup = pick_cs();
    hold  = pick_cs();
    gap   = pick_cs();
    cpol  = 1'($urandom_range(0, 1));
    cpha  = 1'($urandom_range(0, 1));
    case ($urandom_range(
        0, 5
    ))
      0: periods = snslink_pkg::per_t'(1);
      1: periods = snslink_pkg::per_t'(320);
      default: periods = snslink_pkg::per_t'($urandom_range(1, 70));
    endcase
    // The slowest SCK only with short frames (run time).
    if (sck_div == 8'd255 && periods > 3) periods = snslink_pkg::per_t'($urandom_range(1, 3));
    if (sck_div == 8'd0) seen_h2 = 1'b1;
    if (sck_div == 8'd255) seen_div255 = 1'b1;
    if (int'(periods) > max_periods) max_periods = int'(periods);
  endtask

  function automatic snslink_pkg::cs_time_t pick_cs();
    case ($urandom_range(
        0, 5
    ))
      0: return 8'd0;
      1: return 8'd255;
      default: return 8'($urandom_range(0, 6));
    endcase
  endfunction

  // A reset in operation; CPOL is 0 in reset as in the block (FORMAT.CPOL
  // resets with it) or left as it was (the unit used alone); the settings
  // are drawn again after it.
  task automatic reset_pulse();
    #2;
    rst_n = 1'b0;
    model.reset();
    resets++;
    if ($urandom_range(0, 1) == 0) cpol = 1'b0;
    else if (cpol) resets_cpol_high++;
    repeat ($urandom_range(1, 3)) cycle(1'($urandom_range(0, 1)));
    #1;
    rst_n = 1'b1;
    cycle(1'b0);
    new_settings();
  endtask

  // One frame: settings changed in IDLE, a start (in IDLE or in the last
  // GAP cycle of the frame before), starts while busy that must do nothing,
  // the period count lowered in mid-frame now and then.
  task automatic frame();
    int unsigned guard;
    int unsigned lower_at;
    int unsigned lower_to;
    // Half the frames wait for IDLE (new settings there now and then), the
    // others start in the last GAP cycle of the frame before.
    if ($urandom_range(0, 1) == 0) begin
      while (model.state != ST_IDLE) cycle(1'($urandom_range(0, 7) == 0));
      if ($urandom_range(0, 1) == 0) new_settings();
    end
    // Wait in IDLE, or aim at the last GAP cycle.
    while (!(model.state == ST_IDLE || (model.state == ST_GAP && model.cnt == int'(gap)))) begin
      cycle(1'($urandom_range(0, 7) == 0));
    end
    if (model.state == ST_IDLE) repeat ($urandom_range(0, 3)) cycle(1'b0);
    cycle(1'b1);
    lower_at = 0;
    lower_to = 0;
    if (periods > 2 && $urandom_range(0, 3) == 0) begin
      lower_to = $urandom_range(1, int'(periods) - 1);
      lower_at = $urandom_range(1, (int'(periods) * 2 * (int'(sck_div) + 2)));
    end
    guard = 0;
    while (model.state != ST_GAP && guard < 200000) begin
      if (lower_at != 0 && guard == lower_at) begin
        if (lower_to > model.period_idx) lowered_before++;
        else lowered_after++;
        periods = snslink_pkg::per_t'(lower_to);
      end
      cycle(1'($urandom_range(0, 9) == 0));
      guard++;
      if ($urandom_range(0, 20000) == 0) begin
        reset_pulse();
        return;
      end
    end
  endtask

  initial begin
    int unsigned num_frames;
    int unsigned seed;
    if (!$value$plusargs("frames=%d", num_frames)) num_frames = 1500;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles = 0;
    compared = 0;
    mismatch_cycles = 0;
    frames = 0;
    starts_idle = 0;
    starts_last_gap = 0;
    starts_not_ready = 0;
    lowered_before = 0;
    lowered_after = 0;
    resets = 0;
    resets_cpol_high = 0;
    max_periods = 0;
    seen_h2 = 1'b0;
    seen_div255 = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    sck_div = '0;
    setup = '0;
    hold = '0;
    gap = '0;
    cpol = 1'b0;
    cpha = 1'b0;
    periods = snslink_pkg::per_t'(1);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    new_settings();
    for (int unsigned idx = 0; idx < num_frames; idx++) frame();
    repeat (600) cycle(1'b0);
    $display(
        "SUMMARY tb_snslink_timing: %0d cycles compared, %0d mismatching; %0d frames (%0d started in IDLE, %0d in the last GAP cycle), %0d starts while not ready, periods lowered %0d before and %0d after the decision, %0d resets (%0d with CPOL 1)",
        compared, mismatch_cycles, frames, starts_idle, starts_last_gap, starts_not_ready,
        lowered_before, lowered_after, resets, resets_cpol_high);
    report.target($sformatf(
                  "snslink_timing frame timing exact to one clock: %0d cycles compared (sck_o, cs_no, sample_o, tx_next_o, tx_clear_o, ready_o), %0d mismatching, %0d frames, required 0 (make test, bench snslink_timing)",
                  compared,
                  mismatch_cycles,
                  frames
                  ));
    report.finish("",
                  starts_idle > 0 && starts_last_gap > 0 && starts_not_ready > 0 &&
                  lowered_before > 0 && seen_h2 && seen_div255 && max_periods == 320 &&
                  resets_cpol_high > 0);
  end

endmodule
