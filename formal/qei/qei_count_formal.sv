// Proof harness of qei_decoder and qei_counter together, as qei wires them:
// the filtered A and B (the filters' outputs), the mode, the enable, the
// reset mode, MAX, the index reset and the software load are all free in
// every cycle, and the reset may come at any time.
module qei_count_formal #(
    parameter logic [1:0] IDLE_AB = 2'b00
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                a_i,
    input logic                b_i,
    input logic          [2:0] mode_i,
    input logic                enable_i,
    input logic          [1:0] rmode_i,
    input qei_pkg::pos_t       max_i,
    input logic                idx_reset_i,
    input logic                load_i,
    input qei_pkg::pos_t       load_value_i
);

  localparam qei_pkg::pos_t POS_ALL_ONES = '1;

  logic          count_up;
  logic          count_dn;
  logic          phase_err;
  qei_pkg::pos_t pos;
  qei_pkg::pos_t through;
  logic          dir;
  logic          dir_next;
  logic          ovf;
  logic          unf;
  logic          dir_chg;

  qei_decoder #(
      .IDLE_AB(IDLE_AB)
  ) u_decoder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .a_i        (a_i),
      .b_i        (b_i),
      .mode_i     (mode_i),
      .enable_i   (enable_i),
      .count_up_o (count_up),
      .count_dn_o (count_dn),
      .phase_err_o(phase_err)
  );

  qei_counter u_counter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .count_up_i  (count_up),
      .count_dn_i  (count_dn),
      .rmode_i     (rmode_i),
      .max_i       (max_i),
      .idx_reset_i (idx_reset_i),
      .load_i      (load_i),
      .load_value_i(load_value_i),
      .pos_o       (pos),
      .through_o   (through),
      .dir_o       (dir),
      .dir_next_o  (dir_next),
      .ovf_o       (ovf),
      .unf_o       (unf),
      .dir_chg_o   (dir_chg)
  );

  // Formal-only first-cycle marker: the proof starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      m_start_in_reset : assume (!rst_ni);
    end
  end

  // The harness's own record, independent of the units' flops: the lines of
  // the cycle before, whether each changed, and the cycle before's
  // position, wrap point, load and index reset. A load written in cycle
  // t - 2 is the counter's base in cycle t - 1 (load_d2_q). run_q (run2_q)
  // says the last one (two) edges were out of reset.
  logic          run_q;
  logic          run2_q;
  logic          a_last_q;
  logic          b_last_q;
  logic          a_changed_q;
  logic          b_changed_q;
  logic          edge_d2_q;
  logic          both_d2_q;  // a phase error two cycles back
  logic          quad_q;
  logic          enable_q;
  logic          load_d1_q;
  logic          load_d2_q;
  qei_pkg::pos_t load_value_q;
  logic          idx_reset_d1_q;
  logic          up_d1_q;
  logic          dn_d1_q;
  qei_pkg::pos_t pos_d1_q;
  qei_pkg::pos_t top_d1_q;
  qei_pkg::pos_t expected_q;

  logic          a_changed;
  logic          b_changed;
  logic          quadrature;
  qei_pkg::pos_t top;
  qei_pkg::pos_t base;
  qei_pkg::pos_t stepped;
  qei_pkg::pos_t expected;

  assign a_changed = a_i != a_last_q;
  assign b_changed = b_i != b_last_q;
  assign quadrature = (mode_i == qei_pkg::MODE_X4) || (mode_i == qei_pkg::MODE_X2) ||
                      (mode_i == qei_pkg::MODE_X1);

  // The specification's counter (Architecture, Position counter), written
  // from it: base, step with wrap at top, index reset unless a load.
  assign top = (rmode_i == qei_pkg::RMODE_NEVER) ? POS_ALL_ONES : max_i;
  assign base = load_d1_q ? load_value_q : pos;
  always_comb begin
    stepped = base;
    if (count_up) begin
      stepped = (base == top) ? '0 : base + 1'b1;
    end else if (count_dn) begin
      stepped = (base == '0) ? top : base - 1'b1;
    end
  end
  assign expected = (idx_reset_i && !load_d1_q) ? '0 : stepped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q          <= 1'b0;
      run2_q         <= 1'b0;
      a_last_q       <= IDLE_AB[0];
      b_last_q       <= IDLE_AB[1];
      a_changed_q    <= 1'b0;
      b_changed_q    <= 1'b0;
      edge_d2_q      <= 1'b0;
      both_d2_q      <= 1'b0;
      quad_q         <= 1'b0;
      enable_q       <= 1'b0;
      load_d1_q      <= 1'b0;
      load_d2_q      <= 1'b0;
      load_value_q   <= '0;
      idx_reset_d1_q <= 1'b0;
      up_d1_q        <= 1'b0;
      dn_d1_q        <= 1'b0;
      pos_d1_q       <= '0;
      top_d1_q       <= '0;
      expected_q     <= '0;
    end else begin
      run_q          <= 1'b1;
      run2_q         <= run_q;
      a_last_q       <= a_i;
      b_last_q       <= b_i;
      a_changed_q    <= a_changed;
      b_changed_q    <= b_changed;
      edge_d2_q      <= a_changed_q || b_changed_q;
      both_d2_q      <= a_changed_q && b_changed_q && quad_q;
      quad_q         <= quadrature;
      enable_q       <= enable_i;
      load_d1_q      <= load_i;
      load_d2_q      <= load_d1_q;
      load_value_q   <= load_i ? load_value_i : load_value_q;
      idx_reset_d1_q <= idx_reset_i;
      up_d1_q        <= count_up;
      dn_d1_q        <= count_dn;
      pos_d1_q       <= pos;
      top_d1_q       <= top;
      expected_q     <= expected;
    end
  end

  // Each property is one boolean expression over the present cycle and the
  // harness's registered copies (the solver takes no sequences).
  always_comb begin
    if (rst_ni && run_q) begin
      // No count without a filtered edge: a decoder output needs A or B to
      // have changed in the cycle before; at most one output at a time.
      a_no_count_without_edge :
      assert (!(count_up || count_dn || phase_err) || a_changed_q || b_changed_q);
      a_one_outcome : assert (!(count_up && count_dn) && !(phase_err && (count_up || count_dn)));
      // Phase errors never count: in a quadrature mode both lines changed
      // in one filtered cycle gives no count (and a phase error only there;
      // the counting modes read A's rise alone).
      a_phase_error_no_count :
      assert (!(a_changed_q && b_changed_q && quad_q) || (!count_up && !count_dn));
      a_phase_error_quadrature : assert (!phase_err || quad_q);
      // ... and it is flagged, unless the decoder is off; off, nothing.
      a_phase_error_flagged :
      assert (!(a_changed_q && b_changed_q && quad_q && enable_q) || phase_err);
      a_disabled_silent : assert (enable_q || !(count_up || count_dn || phase_err));
      // The position is the specification's counter in every cycle.
      a_position_as_specified : assert (pos == expected_q);
      // Without a load or an index reset the position moves by at most one
      // per cycle, wrapping only at the wrap point.
      a_at_most_one_step :
      assert (load_d2_q || idx_reset_d1_q || pos == pos_d1_q || pos == pos_d1_q + 1'b1 ||
              pos == pos_d1_q - 1'b1 || (pos_d1_q == top_d1_q && pos == '0) ||
              (pos_d1_q == '0 && pos == top_d1_q));
      // Wrap at the maximum both ways: up from top gives 0, down from 0
      // gives top (top is MAX, or 2^32 - 1 in reset mode NEVER).
      a_wrap_up :
      assert (!(up_d1_q && !load_d2_q && !idx_reset_d1_q && pos_d1_q == top_d1_q) || pos == '0);
      a_wrap_down :
      assert (!(dn_d1_q && !load_d2_q && !idx_reset_d1_q && pos_d1_q == '0) || pos == top_d1_q);
    end
    if (rst_ni && run2_q) begin
      // End to end: the position moved only after a filtered edge (through
      // a count), a load or an index reset; and never after a phase error.
      a_move_needs_edge :
      assert (pos == pos_d1_q || idx_reset_d1_q || load_d2_q || ((up_d1_q || dn_d1_q) && edge_d2_q));
      a_phase_error_no_move :
      assert (!(both_d2_q && !load_d2_q && !idx_reset_d1_q) || pos == pos_d1_q);
    end
  end

  // Non-vacuity (cover run): counts both ways, wraps both ways at MAX and
  // at 2^32 - 1, a phase error, a load and an index reset meeting a count.
  c_count_up :
  cover property (@(posedge clk_i) rst_ni && run_q && up_d1_q && pos == pos_d1_q + 1'b1);
  c_count_down :
  cover property (@(posedge clk_i) rst_ni && run_q && dn_d1_q && pos == pos_d1_q - 1'b1);
  c_wrap_up_at_max :
  cover property (@(posedge clk_i) rst_ni && run_q && up_d1_q && pos == '0 &&
                  pos_d1_q == top_d1_q && top_d1_q != POS_ALL_ONES && top_d1_q != '0);
  c_wrap_down_at_max :
  cover property (@(posedge clk_i) rst_ni && run_q && dn_d1_q && pos_d1_q == '0 &&
                  pos == top_d1_q && top_d1_q != POS_ALL_ONES && top_d1_q != '0);
  c_wrap_up_never :
  cover property (@(posedge clk_i) rst_ni && run_q && up_d1_q && pos == '0 &&
                  pos_d1_q == POS_ALL_ONES);
  c_phase_error :
  cover property (@(posedge clk_i) rst_ni && run_q && phase_err);
  c_load_with_count :
  cover property (@(posedge clk_i) rst_ni && run2_q && load_d2_q && up_d1_q);
  c_index_reset_with_count :
  cover property (@(posedge clk_i) rst_ni && run_q && idx_reset_d1_q && dn_d1_q && pos == '0 &&
                  pos_d1_q != '0);

endmodule
