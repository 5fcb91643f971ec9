// Evaluation counts of a concurrent assertion module: the cycles checked, the
// cycles stood down for an expected upset, and the checked cycles in which
// each of its antecedents held, so a reader can see the checks were not
// vacuous; also the flag that a first reset has been applied.
module ec_sva_count #(
    parameter int unsigned NUM_EVENTS = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         upset_expected_i,
    input  logic        [NUM_EVENTS-1:0] events_i,
    output int unsigned                  checked_cycles_o,
    output int unsigned                  disabled_cycles_o,
    output int unsigned                  event_counts_o   [NUM_EVENTS],
    output logic                         reset_seen_o
);

  // Simulation-only counters start from zero at time zero.
  /* verilator lint_off PROCASSINIT */
  int unsigned checked_cycles = 0;
  int unsigned disabled_cycles = 0;
  int unsigned event_counts[NUM_EVENTS] = '{default: 0};
  /* verilator lint_on PROCASSINIT */

  // Out of reset since the edge before: gates the counters without using the
  // asynchronous reset as data (the first cycle after a reset is not counted).
  // It starts low, so edges before the first reset are never counted whatever
  // the random power-up state.
  /* verilator lint_off PROCASSINIT */
  logic counting_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counting_q <= 1'b0;
    end else begin
      counting_q <= 1'b1;
    end
  end

  // A reset has been applied: before the first one the design's flops and
  // the assertion modules' own registers hold unrelated random values.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (counting_q && !upset_expected_i) begin
      checked_cycles <= checked_cycles + 1;
      for (int unsigned index = 0; index < NUM_EVENTS; index++) begin
        if (events_i[index]) event_counts[index] <= event_counts[index] + 1;
      end
    end
    if (counting_q && upset_expected_i) disabled_cycles <= disabled_cycles + 1;
  end

  assign checked_cycles_o  = checked_cycles;
  assign disabled_cycles_o = disabled_cycles;
  assign event_counts_o    = event_counts;
  assign reset_seen_o      = reset_seen_q;

endmodule
