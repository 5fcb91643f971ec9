// 32-bit position counter: software load, count with wrap at MAX (or at
// 2^32 - 1 in reset mode NEVER) both ways, index reset; the direction of
// the last count; overflow, underflow and direction-change events.
module qei_counter (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                count_up_i,
    input  logic                count_dn_i,
    input  logic          [1:0] rmode_i,
    input  qei_pkg::pos_t       max_i,
    input  logic                idx_reset_i,
    input  logic                load_i,
    input  qei_pkg::pos_t       load_value_i,
    output qei_pkg::pos_t       pos_o,
    output qei_pkg::pos_t       through_o,
    output logic                dir_o,
    output logic                dir_next_o,
    output logic                ovf_o,
    output logic                unf_o,
    output logic                dir_chg_o
);

  localparam qei_pkg::pos_t POS_ALL_ONES = '1;
  localparam logic DIR_UP = 1'b1;

  qei_pkg::pos_t pos_q;
  qei_pkg::pos_t load_value_q;
  logic          load_pend_q;
  logic          dir_q;

  qei_pkg::pos_t top;
  qei_pkg::pos_t base;
  qei_pkg::pos_t through;
  logic          base_at_top;
  logic          base_at_zero;
  logic          counting;

  assign top = (rmode_i == qei_pkg::RMODE_NEVER) ? POS_ALL_ONES : max_i;
  // A load registered last cycle is the base, so this cycle's count lands on
  // the loaded value and is never lost.
  assign base = load_pend_q ? load_value_q : pos_q;
  assign base_at_top = (base == top);
  assign base_at_zero = (base == '0);
  assign counting = count_up_i || count_dn_i;

  always_comb begin
    if (count_up_i) begin
      through = base_at_top ? '0 : base + 1'b1;
    end else if (count_dn_i) begin
      through = base_at_zero ? top : base - 1'b1;
    end else begin
      through = base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q        <= '0;
      load_value_q <= '0;
      load_pend_q  <= 1'b0;
      dir_q        <= DIR_UP;
    end else begin
      pos_q        <= (idx_reset_i && !load_pend_q) ? '0 : through;
      load_pend_q  <= load_i;
      load_value_q <= load_i ? load_value_i : load_value_q;
      dir_q        <= counting ? count_up_i : dir_q;
    end
  end

  assign pos_o      = pos_q;
  assign through_o  = through;
  assign dir_o      = dir_q;
  assign dir_next_o = counting ? count_up_i : dir_q;
  assign ovf_o      = count_up_i && base_at_top;
  assign unf_o      = count_dn_i && base_at_zero;
  assign dir_chg_o  = counting && (count_up_i != dir_q);

`ifndef SYNTHESIS
  a_one_direction :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(count_up_i && count_dn_i))
  else $error("qei_counter: count up and down in one cycle");

  // Without load or index reset the position moves by at most one step,
  // modulo the wrap point.
  a_single_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !load_pend_q && !idx_reset_i && count_up_i && pos_q != top
                   |=> pos_q == $past(
      pos_q
  ) + 1'b1)
  else $error("qei_counter: up-count did not step by one");

  a_wrap_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !load_pend_q && count_up_i && pos_q == top |=> pos_q == '0)
  else $error("qei_counter: up-count at the wrap point did not reach 0");

  a_wrap_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !load_pend_q && !idx_reset_i && count_dn_i && pos_q == '0
                   |=> pos_q == $past(
      top
  ))
  else $error("qei_counter: down-count at 0 did not reach the wrap point");

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !load_pend_q && !idx_reset_i && !counting |=> $stable(
      pos_q
  ))
  else $error("qei_counter: position moved without a count, load or reset");

  a_load_applies :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i ##1 !counting |=> pos_q == $past(
      load_value_i, 2
  ))
  else $error("qei_counter: load value not taken");
`endif

endmodule
