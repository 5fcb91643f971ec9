// Quadrature and counting-mode decoder: compares the filtered A and B with
// their values one cycle before and registers a count up, a count down or
// a phase error (both lines changed in one filtered cycle).
module qei_decoder #(
    parameter logic [1:0] IDLE_AB = 2'b00
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       a_i,
    input  logic       b_i,
    input  logic [2:0] mode_i,
    input  logic       enable_i,
    output logic       count_up_o,
    output logic       count_dn_o,
    output logic       phase_err_o
);

  logic a_prev_q;
  logic b_prev_q;
  logic count_up_q;
  logic count_dn_q;
  logic phase_err_q;

  logic a_changed;
  logic b_changed;
  logic a_rose;
  // Forward is A leading B: an A edge counts up when A's new level differs
  // from B, a B edge when B's new level equals A.
  logic a_edge_up;
  logic b_edge_up;
  logic quadrature;
  logic up;
  logic dn;
  logic phase_err;

  assign a_changed = a_i ^ a_prev_q;
  assign b_changed = b_i ^ b_prev_q;
  assign a_rose = a_changed && a_i;
  assign a_edge_up = a_i ^ b_i;
  assign b_edge_up = ~(a_i ^ b_i);
  assign quadrature = (mode_i == qei_pkg::MODE_X4) || (mode_i == qei_pkg::MODE_X2) ||
                      (mode_i == qei_pkg::MODE_X1);
  assign phase_err = quadrature && a_changed && b_changed;

  always_comb begin
    up = 1'b0;
    dn = 1'b0;
    case (qei_pkg::mode_e'(mode_i))
      qei_pkg::MODE_X4: begin
        if (a_changed && !b_changed) begin
          up = a_edge_up;
          dn = !a_edge_up;
        end else if (b_changed && !a_changed) begin
          up = b_edge_up;
          dn = !b_edge_up;
        end
      end
      qei_pkg::MODE_X2: begin
        if (a_changed && !b_changed) begin
          up = a_edge_up;
          dn = !a_edge_up;
        end
      end
      // Only the edge between 00 and 10, both ways, so chatter on it nets 0.
      qei_pkg::MODE_X1: begin
        if (a_changed && !b_changed && !b_i) begin
          up = a_i;
          dn = !a_i;
        end
      end
      qei_pkg::MODE_DIRCNT: begin
        up = a_rose && b_i;
        dn = a_rose && !b_i;
      end
      qei_pkg::MODE_UP: begin
        up = a_rose;
      end
      qei_pkg::MODE_DOWN: begin
        dn = a_rose;
      end
      default: begin
        // Reserved codes are refused at the register; they count nothing.
      end
    endcase
  end

  // The previous levels follow in every cycle, so enabling never counts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_prev_q    <= IDLE_AB[0];
      b_prev_q    <= IDLE_AB[1];
      count_up_q  <= 1'b0;
      count_dn_q  <= 1'b0;
      phase_err_q <= 1'b0;
    end else begin
      a_prev_q    <= a_i;
      b_prev_q    <= b_i;
      count_up_q  <= enable_i && up;
      count_dn_q  <= enable_i && dn;
      phase_err_q <= enable_i && phase_err;
    end
  end

  assign count_up_o  = count_up_q;
  assign count_dn_o  = count_dn_q;
  assign phase_err_o = phase_err_q;

`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {count_up_q, count_dn_q, phase_err_q}
  ))
  else $error("qei_decoder: more than one of up, down, phase error");

  // A count needs a line edge in the cycle before; no edge, no count.
  a_count_needs_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !a_changed && !b_changed |=> !count_up_q && !count_dn_q && !phase_err_q)
  else $error("qei_decoder: count without an edge");

  a_disabled_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !enable_i |=> !count_up_q && !count_dn_q && !phase_err_q)
  else $error("qei_decoder: output while disabled");

  a_phase_only_quadrature :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !quadrature |=> !phase_err_q)
  else $error("qei_decoder: phase error in a counting mode");
`endif

endmodule
