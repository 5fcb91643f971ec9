// Index: qualification by the A/B gating state, rising-edge event aligned
// with the decoder's counts, index count and seen flag, capture of the
// position and direction, index-position error and the reset request.
module qei_index (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 a_i,
    input  logic                 b_i,
    input  logic                 z_i,
    input  logic                 enable_i,
    input  logic                 gate_en_i,
    input  logic                 gate_a_i,
    input  logic                 gate_b_i,
    input  logic          [ 1:0] rmode_i,
    input  logic                 arm_i,
    input  qei_pkg::pos_t        through_i,
    input  logic                 dir_next_i,
    input  qei_pkg::pos_t        max_i,
    output logic                 idx_reset_o,
    output logic                 idx_evt_o,
    output logic                 idx_err_o,
    output qei_pkg::pos_t        idx_pos_o,
    output logic          [31:0] idx_info_o
);

  logic               qual;
  logic               qual_prev_q;
  logic               idx_evt_q;
  qei_pkg::pos_t      idx_pos_q;
  logic               idx_dir_q;
  qei_pkg::idx_cnt_t  idx_cnt_q;
  logic               seen_q;
  qei_pkg::idx_info_t info;

  assign qual = z_i && (!gate_en_i || (a_i == gate_a_i && b_i == gate_b_i));

  // The event is registered so that it meets, in the counter, the count of
  // the A/B edge that opened the gate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qual_prev_q <= 1'b0;
      idx_evt_q   <= 1'b0;
    end else begin
      qual_prev_q <= qual;
      idx_evt_q   <= enable_i && qual && !qual_prev_q;
    end
  end

  always_comb begin
    unique case (qei_pkg::rmode_e'(rmode_i))
      qei_pkg::RMODE_NEVER:       idx_reset_o = 1'b0;
      qei_pkg::RMODE_INDEX:       idx_reset_o = idx_evt_q;
      qei_pkg::RMODE_FIRST_INDEX: idx_reset_o = idx_evt_q && !seen_q;
      qei_pkg::RMODE_MAX_WRAP:    idx_reset_o = 1'b0;
    endcase
  end

  assign idx_err_o = idx_evt_q && seen_q && (rmode_i != qei_pkg::RMODE_NEVER) &&
                     (through_i != '0) && (through_i != max_i);

  // CMD.ARM applies after the index of its cycle, so it wins for the count
  // and the seen flag; the captures are still taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_pos_q <= '0;
      idx_dir_q <= 1'b0;
      idx_cnt_q <= '0;
      seen_q    <= 1'b0;
    end else begin
      if (idx_evt_q) begin
        idx_pos_q <= through_i;
        idx_dir_q <= dir_next_i;
      end
      if (arm_i) begin
        idx_cnt_q <= '0;
        seen_q    <= 1'b0;
      end else if (idx_evt_q) begin
        idx_cnt_q <= idx_cnt_q + 1'b1;
        seen_q    <= 1'b1;
      end
    end
  end

  always_comb begin
    info       = '0;
    info.count = idx_cnt_q;
    info.dir   = idx_dir_q;
    info.seen  = seen_q;
  end

  assign idx_evt_o  = idx_evt_q;
  assign idx_pos_o  = idx_pos_q;
  assign idx_info_o = info;

`ifndef SYNTHESIS
  // An index event is one cycle: the qualified level must fall first.
  a_event_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idx_evt_q |=> !idx_evt_q)
  else $error("qei_index: index event longer than one cycle");

  a_reset_needs_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idx_reset_o |-> idx_evt_q)
  else $error("qei_index: reset request without an index event");

  a_error_needs_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idx_err_o |-> idx_evt_q && seen_q)
  else $error("qei_index: index error without a second index");

  a_seen_after_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idx_evt_q && !arm_i |=> seen_q)
  else $error("qei_index: index not recorded as seen");
`endif

endmodule
