// Compare A and B of one channel: a shadow written by the bus and an active
// register loaded at the selected boundary (never while the global lock is
// set); compare events in the counter's entry cycles.
module pwm_compare (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                shadow_a_we_i,
    input  pwm_pkg::cnt_t       shadow_a_wdata_i,
    input  logic                shadow_b_we_i,
    input  pwm_pkg::cnt_t       shadow_b_wdata_i,
    input  pwm_pkg::load_mode_e loada_i,
    input  pwm_pkg::load_mode_e loadb_i,
    input  logic                lock_i,
    input  pwm_pkg::cnt_t       cnt_i,
    input  pwm_pkg::dir_e       dir_i,
    input  pwm_pkg::tb_evt_t    tb_evt_i,
    output pwm_pkg::cnt_t       cmpa_o,
    output pwm_pkg::cnt_t       cmpb_o,
    output pwm_pkg::cnt_t       shadow_a_o,
    output pwm_pkg::cnt_t       shadow_b_o,
    output pwm_pkg::cmp_evt_t   evt_o
);

  pwm_pkg::cnt_t shadow_a_q;
  pwm_pkg::cnt_t shadow_b_q;
  pwm_pkg::cnt_t shadow_a_d;
  pwm_pkg::cnt_t shadow_b_d;
  pwm_pkg::cnt_t cmpa_q;
  pwm_pkg::cnt_t cmpb_q;
  pwm_pkg::cnt_t cmpa_d;
  pwm_pkg::cnt_t cmpb_d;
  logic match_a;
  logic match_b;
  logic dir_up;

  // Next active value of one compare: the shadow's next value in immediate
  // mode, the shadow as it was before the edge at a selected boundary.
  function automatic pwm_pkg::cnt_t next_active(pwm_pkg::load_mode_e mode, logic lock, logic zero,
                                                logic period, pwm_pkg::cnt_t active,
                                                pwm_pkg::cnt_t shadow, pwm_pkg::cnt_t shadow_next);
    pwm_pkg::cnt_t result;
    result = active;
    if (!lock) begin
      unique case (mode)
        pwm_pkg::LOAD_ZERO:   result = zero ? shadow : active;
        pwm_pkg::LOAD_PERIOD: result = period ? shadow : active;
        pwm_pkg::LOAD_BOTH:   result = (zero || period) ? shadow : active;
        pwm_pkg::LOAD_IMM:    result = shadow_next;
      endcase
    end
    return result;
  endfunction

  assign shadow_a_d = shadow_a_we_i ? shadow_a_wdata_i : shadow_a_q;
  assign shadow_b_d = shadow_b_we_i ? shadow_b_wdata_i : shadow_b_q;
  assign cmpa_d = next_active(
      loada_i, lock_i, tb_evt_i.zero, tb_evt_i.period, cmpa_q, shadow_a_q, shadow_a_d
  );
  assign cmpb_d = next_active(
      loadb_i, lock_i, tb_evt_i.zero, tb_evt_i.period, cmpb_q, shadow_b_q, shadow_b_d
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_a_q <= '0;
      shadow_b_q <= '0;
      cmpa_q     <= '0;
      cmpb_q     <= '0;
    end else begin
      shadow_a_q <= shadow_a_d;
      shadow_b_q <= shadow_b_d;
      cmpa_q     <= cmpa_d;
      cmpb_q     <= cmpb_d;
    end
  end

  assign match_a = tb_evt_i.entry && (cnt_i == cmpa_q);
  assign match_b = tb_evt_i.entry && (cnt_i == cmpb_q);
  assign dir_up = (dir_i == pwm_pkg::DIR_UP);

  assign evt_o = '{
          cbd: match_b && !dir_up,
          cbu: match_b && dir_up,
          cad: match_a && !dir_up,
          cau: match_a && dir_up
      };

  assign cmpa_o = cmpa_q;
  assign cmpb_o = cmpb_q;
  assign shadow_a_o = shadow_a_q;
  assign shadow_b_o = shadow_b_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // The active registers change only when unlocked, at their boundary or in
  // immediate mode.
  a_cmpa_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmpa_d != cmpa_q |-> !lock_i && (loada_i == pwm_pkg::LOAD_IMM
      || (tb_evt_i.zero && loada_i inside {pwm_pkg::LOAD_ZERO, pwm_pkg::LOAD_BOTH})
      || (tb_evt_i.period && loada_i inside {pwm_pkg::LOAD_PERIOD, pwm_pkg::LOAD_BOTH})))
  else $error("pwm_compare: compare A active changed outside its boundary");

  a_cmpb_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmpb_d != cmpb_q |-> !lock_i && (loadb_i == pwm_pkg::LOAD_IMM
      || (tb_evt_i.zero && loadb_i inside {pwm_pkg::LOAD_ZERO, pwm_pkg::LOAD_BOTH})
      || (tb_evt_i.period && loadb_i inside {pwm_pkg::LOAD_PERIOD, pwm_pkg::LOAD_BOTH})))
  else $error("pwm_compare: compare B active changed outside its boundary");

  // Events only in entry cycles, at most one direction per compare.
  a_events_in_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|evt_o) |-> tb_evt_i.entry && !(evt_o.cau && evt_o.cad) && !(evt_o.cbu && evt_o.cbd))
  else $error("pwm_compare: compare event outside an entry cycle or in both directions");
  // verilog_format: on
`endif

endmodule
