// Action qualifier of one channel: outputs A and B are flops that the
// highest-priority event of the cycle with an action sets, clears or
// toggles; one action per cycle keeps 0% and 100% duty free of glitches.
module pwm_action (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              zero_i,
    input  logic              period_i,
    input  pwm_pkg::cmp_evt_t cmp_evt_i,
    input  pwm_pkg::aq_ctrl_t aq_a_i,
    input  pwm_pkg::aq_ctrl_t aq_b_i,
    output logic              aq_a_o,
    output logic              aq_b_o
);

  logic aq_a_q;
  logic aq_b_q;
  logic aq_a_d;
  logic aq_b_d;
  pwm_pkg::aq_act_e act_a;
  pwm_pkg::aq_act_e act_b;

  // The action of the cycle: events in priority order CBD, CBU, CAD, CAU,
  // period, zero; an event whose action is none does not mask a lower one.
  function automatic pwm_pkg::aq_act_e select_action(pwm_pkg::aq_ctrl_t aq_cfg, logic zero,
                                                     logic period, pwm_pkg::cmp_evt_t cmp_evt);
    pwm_pkg::aq_act_e result;
    result = pwm_pkg::AQ_NONE;
    if (zero && aq_cfg.zro != pwm_pkg::AQ_NONE) begin
      result = aq_cfg.zro;
    end
    if (period && aq_cfg.prd != pwm_pkg::AQ_NONE) begin
      result = aq_cfg.prd;
    end
    if (cmp_evt.cau && aq_cfg.cau != pwm_pkg::AQ_NONE) begin
      result = aq_cfg.cau;
    end
    if (cmp_evt.cad && aq_cfg.cad != pwm_pkg::AQ_NONE) begin
      result = aq_cfg.cad;
    end
    if (cmp_evt.cbu && aq_cfg.cbu != pwm_pkg::AQ_NONE) begin
      result = aq_cfg.cbu;
    end
    if (cmp_evt.cbd && aq_cfg.cbd != pwm_pkg::AQ_NONE) begin
      result = aq_cfg.cbd;
    end
    return result;
  endfunction

  function automatic logic apply_action(pwm_pkg::aq_act_e action, logic current);
    logic result;
    unique case (action)
      pwm_pkg::AQ_CLEAR:  result = 1'b0;
      pwm_pkg::AQ_SET:    result = 1'b1;
      pwm_pkg::AQ_TOGGLE: result = !current;
      pwm_pkg::AQ_NONE:   result = current;
    endcase
    return result;
  endfunction

  assign act_a  = select_action(aq_a_i, zero_i, period_i, cmp_evt_i);
  assign act_b  = select_action(aq_b_i, zero_i, period_i, cmp_evt_i);
  assign aq_a_d = apply_action(act_a, aq_a_q);
  assign aq_b_d = apply_action(act_b, aq_b_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aq_a_q <= 1'b0;
      aq_b_q <= 1'b0;
    end else begin
      aq_a_q <= aq_a_d;
      aq_b_q <= aq_b_d;
    end
  end

  assign aq_a_o = aq_a_q;
  assign aq_b_o = aq_b_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // An output changes only after a cycle with an event (never between
  // events, so the duty is glitch free).
  a_change_only_on_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !zero_i && !period_i && cmp_evt_i == '0 |=> $stable(aq_a_q) && $stable(aq_b_q))
  else $error("pwm_action: output changed without a counter event");

  // A highest-priority compare B down event with an action always decides.
  a_cbd_priority :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmp_evt_i.cbd && aq_a_i.cbd != pwm_pkg::AQ_NONE |-> act_a == aq_a_i.cbd)
  else $error("pwm_action: compare B down did not have the top priority");
  // verilog_format: on
`endif

endmodule
