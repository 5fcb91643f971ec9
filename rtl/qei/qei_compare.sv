// Position compare: active value and shadow (loaded at the next match, or
// at once when the shadow is off), match on the cycle the position becomes
// equal, and an output pulse of WIDTH + 1 cycles, restarted by a new match.
module qei_compare (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  qei_pkg::pos_t    pos_i,
    input  logic             enable_i,
    input  logic             shadow_mode_i,
    input  logic             shadow_write_i,
    input  qei_pkg::pos_t    shadow_value_i,
    input  qei_pkg::cmp_pw_t width_i,
    output qei_pkg::pos_t    cmp_o,
    output qei_pkg::pos_t    shadow_o,
    output logic             pending_o,
    output logic             match_o,
    output logic             pulse_o
);

  qei_pkg::pos_t    cmp_q;
  qei_pkg::pos_t    shadow_q;
  logic             pending_q;
  logic             eq_prev_q;
  logic             pulse_q;
  qei_pkg::cmp_pw_t pulse_left_q;

  logic             equal;
  logic             match;

  assign equal = (pos_i == cmp_q);
  assign match = enable_i && equal && !eq_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_q     <= '0;
      shadow_q  <= '0;
      pending_q <= 1'b0;
    end else begin
      if (shadow_write_i) begin
        shadow_q <= shadow_value_i;
      end
      // A direct write wins over the transfer; a shadowed write of the match
      // cycle waits for the next match.
      if (shadow_write_i && !shadow_mode_i) begin
        cmp_q     <= shadow_value_i;
        pending_q <= 1'b0;
      end else begin
        if (match && pending_q) begin
          cmp_q <= shadow_q;
        end
        pending_q <= shadow_write_i || (pending_q && !match);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_prev_q    <= 1'b0;
      pulse_q      <= 1'b0;
      pulse_left_q <= '0;
    end else if (!enable_i) begin
      eq_prev_q    <= 1'b0;
      pulse_q      <= 1'b0;
      pulse_left_q <= '0;
    end else begin
      eq_prev_q <= equal;
      if (match) begin
        pulse_q      <= 1'b1;
        pulse_left_q <= width_i;
      end else if (pulse_q) begin
        if (pulse_left_q == '0) begin
          pulse_q <= 1'b0;
        end else begin
          pulse_left_q <= pulse_left_q - 1'b1;
        end
      end
    end
  end

  assign cmp_o     = cmp_q;
  assign shadow_o  = shadow_q;
  assign pending_o = pending_q;
  assign match_o   = match;
  assign pulse_o   = pulse_q;

`ifndef SYNTHESIS
  a_match_is_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) match |=> !match)
  else $error("qei_compare: two matches in a row");

  a_pulse_after_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) match |=> pulse_q)
  else $error("qei_compare: no pulse after a match");

  a_pulse_needs_enable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |=> !pulse_q)
  else $error("qei_compare: pulse while disabled");

  a_transfer_at_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   match && pending_q && !shadow_write_i |=> cmp_q == $past(
      shadow_q
  ) && !pending_q)
  else $error("qei_compare: shadow not transferred at the match");
`endif

endmodule
