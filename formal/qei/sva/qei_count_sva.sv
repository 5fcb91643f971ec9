// Concurrent twins of the qei_count_prove properties, bound into every qei
// instance of the top benches: decoder and position counter together, from
// the filtered lines, the controls and the position, with the harness's
// registered copies kept here.
module qei_count_sva (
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
    input qei_pkg::pos_t       load_value_i,
    input logic                count_up_i,
    input logic                count_dn_i,
    input logic                phase_err_i,
    input qei_pkg::pos_t       pos_i
);

  localparam qei_pkg::pos_t POS_ALL_ONES = '1;

  logic          a_last_q;
  logic          b_last_q;
  logic          started_q;
  logic          load_d1_q;
  qei_pkg::pos_t load_value_q;

  logic          a_changed;
  logic          b_changed;
  logic          quadrature;
  qei_pkg::pos_t top;
  qei_pkg::pos_t base;
  qei_pkg::pos_t stepped;
  qei_pkg::pos_t expected;

  // The previous levels start from the first edge after reset, so no
  // reset level is assumed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q    <= 1'b0;
      a_last_q     <= 1'b0;
      b_last_q     <= 1'b0;
      load_d1_q    <= 1'b0;
      load_value_q <= '0;
    end else begin
      started_q    <= 1'b1;
      a_last_q     <= a_i;
      b_last_q     <= b_i;
      load_d1_q    <= load_i;
      load_value_q <= load_i ? load_value_i : load_value_q;
    end
  end

  assign a_changed = a_i != a_last_q;
  assign b_changed = b_i != b_last_q;
  assign quadrature = (mode_i == qei_pkg::MODE_X4) || (mode_i == qei_pkg::MODE_X2) ||
                      (mode_i == qei_pkg::MODE_X1);
  assign top = (rmode_i == qei_pkg::RMODE_NEVER) ? POS_ALL_ONES : max_i;
  assign base = load_d1_q ? load_value_q : pos_i;
  always_comb begin
    stepped = base;
    if (count_up_i) begin
      stepped = (base == top) ? '0 : base + 1'b1;
    end else if (count_dn_i) begin
      stepped = (base == '0) ? top : base - 1'b1;
    end
  end
  assign expected = (idx_reset_i && !load_d1_q) ? '0 : stepped;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_no_count_without_edge :
  assert property (started_q && !a_changed && !b_changed |=> !count_up_i && !count_dn_i &&
                   !phase_err_i)
  else $error("qei_count_sva: decoder output without a filtered edge");

  a_phase_error_no_count :
  assert property (started_q && quadrature && a_changed && b_changed |=> !count_up_i && !count_dn_i)
  else $error("qei_count_sva: a phase error counted");

  a_phase_error_flagged :
  assert property (started_q && quadrature && enable_i && a_changed && b_changed |=> phase_err_i)
  else $error("qei_count_sva: a phase error not flagged");

  a_position_as_specified :
  assert property (started_q |=> pos_i == $past(expected))
  else $error("qei_count_sva: position differs from the specified counter");

  a_wrap_up :
  assert property (started_q && count_up_i && !load_d1_q && !idx_reset_i && pos_i == top
                   |=> pos_i == '0)
  else $error("qei_count_sva: up-count at the wrap point did not reach 0");

  a_wrap_down :
  assert property (started_q && count_dn_i && !load_d1_q && !idx_reset_i && pos_i == '0
                   |=> pos_i == $past(
      top
  ))
  else $error("qei_count_sva: down-count at 0 did not reach the wrap point");

endmodule
