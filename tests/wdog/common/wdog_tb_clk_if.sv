// Bench clocks and resets of wdog: the bus clock and the watchdog clock run
// from independent generators (own period, jitter, stop and restart), each
// reset is driven on its own, and a reference clock that never stops ends
// a hung run (a stopped block clock must not hide a hang).
interface wdog_tb_clk_if;
  // Time grid (units of 1 ps, GRID = 8): bus edges fall on 0 mod 8, watchdog
  // edges on 4 mod 8, so the two never coincide and any phase down to 4 ps
  // either way occurs; benches change resets at 2 or 6 mod 8 and sample at
  // an edge + 3, never in the same time step as an edge.
  logic bus_clk = 1'b0;
  logic wd_clk = 1'b0;
  logic bus_rst_n;
  logic wd_rst_n;
  logic ref_clk = 1'b0;

  localparam int unsigned GRID = 8;

  // Half periods in time units, multiples of GRID; jitter adds a multiple
  // of GRID from 0 to *_jitter to each half period (the phase between the
  // clocks drifts at random); a shift (a multiple of GRID) is added once
  // to the next half period (a step of phase). Initial values sit in the
  // declarations, so they are in place before any bench process changes
  // them at time 0.
  int unsigned bus_half = 1248;
  int unsigned wd_half = 10000;
  int unsigned bus_jitter = 0;
  int unsigned wd_jitter = 0;
  int unsigned bus_shift = 0;
  int unsigned wd_shift = 0;
  bit bus_run = 1'b1;
  bit wd_run = 1'b1;

  // Rising edges so far, per clock (a reader at an edge sees the count
  // before it).
  longint unsigned bus_edges = 0;
  longint unsigned wd_edges = 0;

  // The reference clock is slow so that it adds few events to a run.
  localparam int unsigned REF_HALF = 50000;
  longint unsigned ref_edges = 0;
  longint unsigned ref_limit = 2_000_000;

  initial void'($value$plusargs("watchdog=%d", ref_limit));

  // A stopped clock holds its level; it resumes at a half-period boundary
  // of its own generator, so the restart phase is arbitrary.
  function automatic int unsigned jitter_of(int unsigned jitter);
    if (jitter < GRID) return 0;
    return GRID * $urandom_range(0, jitter / GRID);
  endfunction

  initial begin
    forever begin
      int unsigned half;
      half = bus_half + bus_shift + jitter_of(bus_jitter);
      bus_shift = 0;
      #(half);
      if (bus_run) bus_clk = !bus_clk;
    end
  end

  initial begin
    #(GRID / 2);
    forever begin
      int unsigned half;
      half = wd_half + wd_shift + jitter_of(wd_jitter);
      wd_shift = 0;
      #(half);
      if (wd_run) wd_clk = !wd_clk;
    end
  end

  always @(posedge bus_clk) bus_edges <= bus_edges + 1;
  always @(posedge wd_clk) wd_edges <= wd_edges + 1;

  // Run watchdog on the reference clock: REF_HALF units a half period,
  // ref_limit rising edges (or +watchdog=N) end the run with TEST FAILED.
  initial begin
    forever begin
      #(REF_HALF);
      ref_clk = !ref_clk;
    end
  end

  always @(posedge ref_clk) begin
    ref_edges <= ref_edges + 1;
    if (ref_edges + 1 >= ref_limit) begin
      $display("TEST FAILED: watchdog after %0d reference cycles", ref_edges + 1);
      $fatal(1, "watchdog");
    end
  end
endinterface
