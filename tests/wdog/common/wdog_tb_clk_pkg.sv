// Clock and reset plans of the wdog benches: a random ratio of the watchdog
// period to the bus period (1:2 to 1:20 by default), drifting phase, a
// clock stopped and restarted, either reset asserted alone or both together,
// always asynchronously and on the time grid of wdog_tb_clk_if.
package wdog_tb_clk_pkg;

  localparam int unsigned GRID = 8;
  // Bus clock about 400 MHz: 2,496 time units (ps) a period.
  localparam int unsigned BUS_HALF = 1248;

  // Rounds a half period to the grid (never below one grid step).
  function automatic int unsigned on_grid(int unsigned length);
    int unsigned rounded;
    rounded = ((length + GRID / 2) / GRID) * GRID;
    return (rounded < GRID) ? GRID : rounded;
  endfunction

  function automatic int unsigned gcd(int unsigned a_in, int unsigned b_in);
    int unsigned a;
    int unsigned b;
    int unsigned rest;
    a = a_in;
    b = b_in;
    while (b != 0) begin
      rest = a % b;
      a = b;
      b = rest;
    end
    return a;
  endfunction

  // Waits until the time is residue mod GRID (at least one unit later).
  task automatic to_grid(int unsigned residue);
    int unsigned now_mod;
    int unsigned wait_units;
    now_mod = int'($time % 64'(GRID));
    wait_units = (residue + GRID - now_mod) % GRID;
    if (wait_units == 0) wait_units = GRID;
    #(wait_units);
  endtask

  class wdog_clk_ctrl;
    virtual wdog_tb_clk_if vif;
    // Watchdog period over bus period, drawn in [ratio_min, ratio_max].
    real ratio_min;
    real ratio_max;
    real ratio;
    int unsigned bus_stops;
    int unsigned wd_stops;
    int unsigned bus_resets;
    int unsigned wd_resets;
    int unsigned both_resets;

    function new(virtual wdog_tb_clk_if vif_in);
      vif = vif_in;
      ratio_min = 2.0;
      ratio_max = 20.0;
      ratio = 8.0;
      bus_stops = 0;
      wd_stops = 0;
      bus_resets = 0;
      wd_resets = 0;
      both_resets = 0;
    endfunction

    // Sets the ratio and the jitter; jitter_permille of a half period is the
    // largest random addition to each half period of either clock. The
    // watchdog half period, in grid steps, is made coprime to the bus half
    // period's, so that even without jitter the watchdog edges walk through
    // every phase of the bus period (in steps of two grid units).
    function void set_ratio(real ratio_in, int unsigned jitter_permille);
      int unsigned wd_half;
      ratio   = ratio_in;
      wd_half = on_grid(int'(ratio * real'(BUS_HALF)));
      for (int unsigned step = 0; step < 64; step++) begin
        if (gcd(wd_half / GRID + step, BUS_HALF / GRID) == 1) begin
          wd_half += step * GRID;
          break;
        end
        if (wd_half / GRID > step + 1 && gcd(wd_half / GRID - step, BUS_HALF / GRID) == 1) begin
          wd_half -= step * GRID;
          break;
        end
      end
      vif.bus_half = BUS_HALF;
      vif.wd_half = wd_half;
      vif.bus_jitter = BUS_HALF * jitter_permille / 1000;
      vif.wd_jitter = wd_half * jitter_permille / 1000;
    endfunction

    // A random ratio in [ratio_min, ratio_max] with a random fraction, so
    // that the phase drifts even without jitter; jitter up to 5%.
    function void random_ratio();
      real pick;
      pick = ratio_min + (ratio_max - ratio_min) * real'($urandom_range(0, 100000)) / 100000.0;
      set_ratio(pick, $urandom_range(0, 50));
    endfunction

    // A ratio drawn log-uniform in [ratio_min, ratio_max] (for unit benches
    // that run either clock faster), jitter up to jitter_max permille.
    function void random_ratio_log(int unsigned jitter_max = 50);
      real pick;
      pick = $ln(ratio_min) +
          ($ln(ratio_max) - $ln(ratio_min)) * real'($urandom_range(0, 100000)) / 100000.0;
      set_ratio($exp(pick), $urandom_range(0, jitter_max));
    endfunction

    // A step of phase: the next half period of the watchdog clock is longer
    // by about shift units.
    function void shift_wd(int unsigned shift);
      vif.wd_shift = on_grid(shift);
    endfunction

    // Watchdog period in bus periods as the generator runs it (no jitter).
    function real wd_period_in_bus();
      return real'(vif.wd_half) / real'(vif.bus_half);
    endfunction

    // Stops a clock for about the given time in units (it holds its level
    // and resumes at a grid point of its own generator).
    task automatic stop_bus_for(time duration);
      vif.bus_run = 1'b0;
      bus_stops++;
      #(duration);
      vif.bus_run = 1'b1;
    endtask

    task automatic stop_wd_for(time duration);
      vif.wd_run = 1'b0;
      wd_stops++;
      #(duration);
      vif.wd_run = 1'b1;
    endtask

    // A random point between two edges of the given clock, on a reset slot
    // of the grid (2 or 6 mod GRID, never an edge of either clock).
    task automatic between_edges(bit wd_side);
      int unsigned half;
      half = wd_side ? vif.wd_half : vif.bus_half;
      if (wd_side) @(posedge vif.wd_clk);
      else @(posedge vif.bus_clk);
      #($urandom_range(1, (half > 2 * GRID) ? half - 2 * GRID : 1));
      to_grid(($urandom_range(0, 1) == 0) ? 2 : 6);
    endtask

    // Called at a bus edge: waits until a random reset slot of the grid in
    // the first half of the bus cycle that edge began.
    task automatic into_bus_cycle();
      #($urandom_range(1, (vif.bus_half > 2 * GRID) ? vif.bus_half - 2 * GRID : 1));
      to_grid(($urandom_range(0, 1) == 0) ? 2 : 6);
    endtask

    // System reset (bus side): low for low_cycles bus clocks.
    task automatic bus_reset(int unsigned low_cycles);
      between_edges(1'b0);
      vif.bus_rst_n = 1'b0;
      bus_resets++;
      repeat (low_cycles) @(posedge vif.bus_clk);
      to_grid(2);
      vif.bus_rst_n = 1'b1;
    endtask

    // Power-on reset (watchdog side): low for low_cycles watchdog clocks.
    task automatic wd_reset(int unsigned low_cycles);
      between_edges(1'b1);
      vif.wd_rst_n = 1'b0;
      wd_resets++;
      repeat (low_cycles) @(posedge vif.wd_clk);
      to_grid(6);
      vif.wd_rst_n = 1'b1;
    endtask

    // Both together: asserted in one time step at a random point, each
    // released in its own domain after low_cycles of its clock.
    task automatic both_reset(int unsigned low_cycles);
      #($urandom_range(1, 2 * vif.wd_half));
      to_grid(($urandom_range(0, 1) == 0) ? 2 : 6);
      vif.bus_rst_n = 1'b0;
      vif.wd_rst_n  = 1'b0;
      both_resets++;
      fork
        begin
          repeat (low_cycles) @(posedge vif.bus_clk);
          to_grid(2);
          vif.bus_rst_n = 1'b1;
        end
        begin
          repeat (low_cycles) @(posedge vif.wd_clk);
          to_grid(6);
          vif.wd_rst_n = 1'b1;
        end
      join
    endtask
  endclass

endpackage
