// Glitch filter of one encoder line: a new level passes after N samples in
// a row that differ from the output, taken every P clocks with the sample
// clock restarted whenever the line returns to the output level; so the
// output follows exactly the levels that stand N x P cycles.
module qei_filter #(
    parameter logic RESET_LEVEL = 1'b0
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            level_i,
    input  qei_pkg::presc_t presc_i,
    input  qei_pkg::depth_t depth_i,
    output logic            level_o
);

  qei_pkg::presc_t pre_q;
  qei_pkg::depth_t smp_q;
  logic            level_q;

  // The >= compares keep the filter defined when PRESC or DEPTH is lowered
  // below a running count: the next cycle takes the sample or passes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q   <= '0;
      smp_q   <= '0;
      level_q <= RESET_LEVEL;
    end else if (level_i == level_q) begin
      pre_q <= '0;
      smp_q <= '0;
    end else if (pre_q >= presc_i) begin
      pre_q <= '0;
      if (smp_q >= depth_i) begin
        level_q <= level_i;
        smp_q   <= '0;
      end else begin
        smp_q <= smp_q + 1'b1;
      end
    end else begin
      pre_q <= pre_q + 1'b1;
    end
  end

  assign level_o = level_q;

`ifndef SYNTHESIS
  // Independent run length: cycles in a row, this one included, that the
  // input has differed from the output; and whether the settings changed
  // during the run (lowering them may end a run early by design).
  int unsigned     run_len_q;
  int unsigned     run_len;
  logic            settings_changed_q;
  logic            settings_changed;
  logic            passing;
  qei_pkg::presc_t presc_prev_q;
  qei_pkg::depth_t depth_prev_q;
  assign passing = (level_i != level_q) && (pre_q >= presc_i) && (smp_q >= depth_i);
  assign run_len = (level_i != level_q) ? run_len_q + 1 : 0;
  assign settings_changed = settings_changed_q || (presc_i != presc_prev_q) ||
                            (depth_i != depth_prev_q);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presc_prev_q <= '0;
      depth_prev_q <= '0;
    end else begin
      presc_prev_q <= presc_i;
      depth_prev_q <= depth_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_len_q          <= 0;
      settings_changed_q <= 1'b0;
    end else if (level_i != level_q && !passing) begin
      run_len_q          <= run_len;
      settings_changed_q <= settings_changed;
    end else begin
      run_len_q          <= 0;
      settings_changed_q <= 1'b0;
    end
  end

  // With steady settings the output moves exactly when the new level has
  // stood N x P cycles: never earlier (a glitch is dropped), never later.
  a_pass_after_n_times_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (level_i != level_q) && !settings_changed
                   |-> ((run_len == (32'(presc_i) + 32'd1) * (32'(depth_i) + 32'd1)) == passing))
  else
    $error(
        "qei_filter: pass %0d after %0d cycles, N x P is %0d",
        passing,
        run_len,
        (32'(presc_i) + 32'd1) * (32'(depth_i) + 32'd1)
    );

  // The output only ever takes the level the input held.
  a_change_only_to_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      level_q
  ) |-> level_q == $past(
      level_i
  ))
  else $error("qei_filter: output took a level the input did not hold");

  // A cycle with the input at the output level restarts both counters.
  a_restart_on_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   level_i == level_q |=> pre_q == '0 && smp_q == '0)
  else $error("qei_filter: counters not restarted");
`endif

endmodule
