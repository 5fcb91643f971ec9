// PWM time base: prescaler, 16-bit up or up-down counter with the direction
// of its next step, period shadow and active period, phase load on a sync
// event, sync output; zero and period events in the counter's entry cycles.
module pwm_timebase (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                en_i,
    input  pwm_pkg::cnt_mode_e  mode_i,
    input  logic                lock_i,
    input  logic                prd_imm_i,
    input  logic                phsen_i,
    input  pwm_pkg::dir_e       phsdir_i,
    input  pwm_pkg::synco_sel_e synco_sel_i,
    input  pwm_pkg::presc_t     prescale_i,
    input  pwm_pkg::cnt_t       phase_i,
    input  logic                prd_we_i,
    input  pwm_pkg::cnt_t       prd_wdata_i,
    input  logic                sync_async_i,
    input  logic                swsync_i,
    input  logic                cmpb0_evt_i,
    output pwm_pkg::cnt_t       cnt_o,
    output pwm_pkg::dir_e       dir_o,
    output pwm_pkg::cnt_t       prd_o,
    output pwm_pkg::cnt_t       prd_shadow_o,
    output pwm_pkg::tb_evt_t    evt_o,
    output logic                sync_o
);

  localparam pwm_pkg::cnt_t CNT_ZERO = '0;
  localparam pwm_pkg::cnt_t CNT_ONE = pwm_pkg::cnt_t'(1);
  localparam pwm_pkg::presc_t PRESC_ONE = pwm_pkg::presc_t'(1);

  pwm_pkg::presc_t presc_q;
  pwm_pkg::presc_t presc_d;
  pwm_pkg::cnt_t cnt_q;
  pwm_pkg::cnt_t cnt_d;
  pwm_pkg::dir_e dir_q;
  pwm_pkg::dir_e dir_d;
  logic entry_q;
  pwm_pkg::cnt_t prd_q;
  pwm_pkg::cnt_t prd_d;
  pwm_pkg::cnt_t prd_shadow_q;
  pwm_pkg::cnt_t prd_shadow_d;
  logic sync_s;
  logic sync_prev_q;
  logic swsync_q;
  logic sync_evt;
  logic sync_o_q;
  logic sync_o_d;
  logic tick;
  logic load;
  logic zero;
  logic period;
  pwm_pkg::cnt_t step_value;
  pwm_pkg::dir_e step_dir;
  pwm_pkg::dir_e load_dir;
  logic step_down;

  // The sync pin is asynchronous: it enters through the synchronizer and
  // its rising edge is the event; a CMD.SWSYNC write is registered first so
  // both sources reach the counter from flops.
  cmn_sync #(
      .WIDTH (1),
      .STAGES(pwm_pkg::SYNC_STAGES)
  ) u_sync_in (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(sync_async_i),
      .sync_o (sync_s)
  );

  assign sync_evt = (sync_s && !sync_prev_q) || swsync_q;

  assign tick = en_i && (presc_q >= prescale_i);
  assign load = phsen_i && sync_evt;
  assign presc_d = (!en_i || tick || load) ? '0 : presc_q + PRESC_ONE;

  // Next step of the counter; step_down is the direction the step takes in
  // up-down mode (0 always steps up, at or above the period always down).
  always_comb begin
    step_down  = 1'b0;
    step_value = cnt_q;
    step_dir   = pwm_pkg::DIR_UP;
    if (mode_i == pwm_pkg::MODE_UP) begin
      step_value = (cnt_q >= prd_q) ? CNT_ZERO : cnt_q + CNT_ONE;
      step_dir   = pwm_pkg::DIR_UP;
    end else begin
      step_down = (cnt_q != CNT_ZERO) && ((cnt_q >= prd_q) || (dir_q == pwm_pkg::DIR_DOWN));
      if (prd_q == CNT_ZERO) begin
        step_value = CNT_ZERO;
      end else if (step_down) begin
        step_value = cnt_q - CNT_ONE;
      end else begin
        step_value = cnt_q + CNT_ONE;
      end
      if (step_value == CNT_ZERO) begin
        step_dir = pwm_pkg::DIR_UP;
      end else if (step_value >= prd_q) begin
        step_dir = pwm_pkg::DIR_DOWN;
      end else begin
        step_dir = step_down ? pwm_pkg::DIR_DOWN : pwm_pkg::DIR_UP;
      end
    end
  end

  // Direction after a phase load: the loaded value's own rule in up-down
  // mode, PHSDIR only strictly between 0 and the period.
  always_comb begin
    if (mode_i == pwm_pkg::MODE_UP || phase_i == CNT_ZERO) begin
      load_dir = pwm_pkg::DIR_UP;
    end else if (phase_i >= prd_q) begin
      load_dir = pwm_pkg::DIR_DOWN;
    end else begin
      load_dir = phsdir_i;
    end
  end

  // A phase load wins over a tick.
  always_comb begin
    cnt_d = cnt_q;
    dir_d = dir_q;
    if (load) begin
      cnt_d = phase_i;
      dir_d = load_dir;
    end else if (tick) begin
      cnt_d = step_value;
      dir_d = step_dir;
    end
  end

  // Events of the entry cycle, from registers only.
  assign zero = entry_q && (cnt_q == CNT_ZERO);
  assign period = entry_q && (cnt_q == prd_q);

  // Period shadow and active period: immediate mode copies the shadow's
  // next value at every edge, shadow mode at the end of a zero event; the
  // global lock holds the active period in both.
  assign prd_shadow_d = prd_we_i ? prd_wdata_i : prd_shadow_q;
  always_comb begin
    prd_d = prd_q;
    if (!lock_i) begin
      if (prd_imm_i) begin
        prd_d = prd_shadow_d;
      end else if (zero) begin
        prd_d = prd_shadow_q;
      end
    end
  end

  always_comb begin
    unique case (synco_sel_i)
      pwm_pkg::SYNCO_NONE: sync_o_d = 1'b0;
      pwm_pkg::SYNCO_PASS: sync_o_d = sync_evt;
      pwm_pkg::SYNCO_ZERO: sync_o_d = zero;
      pwm_pkg::SYNCO_CMPB: sync_o_d = cmpb0_evt_i;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presc_q      <= '0;
      cnt_q        <= '0;
      dir_q        <= pwm_pkg::DIR_UP;
      entry_q      <= 1'b0;
      prd_q        <= '0;
      prd_shadow_q <= '0;
      sync_prev_q  <= 1'b0;
      swsync_q     <= 1'b0;
      sync_o_q     <= 1'b0;
    end else begin
      presc_q      <= presc_d;
      cnt_q        <= cnt_d;
      dir_q        <= dir_d;
      entry_q      <= tick || load;
      prd_q        <= prd_d;
      prd_shadow_q <= prd_shadow_d;
      sync_prev_q  <= sync_s;
      swsync_q     <= swsync_i;
      sync_o_q     <= sync_o_d;
    end
  end

  assign cnt_o        = cnt_q;
  assign dir_o        = dir_q;
  assign prd_o        = prd_q;
  assign prd_shadow_o = prd_shadow_q;
  assign evt_o        = '{entry: entry_q, zero: zero, period: period};
  assign sync_o       = sync_o_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // Up mode never counts down.
  a_up_mode_dir :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tick && !load && mode_i == pwm_pkg::MODE_UP |=> dir_q == pwm_pkg::DIR_UP)
  else $error("pwm_timebase: down direction in up mode");

  // Without a tick or a load the counter and its direction hold.
  a_hold_without_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tick && !load |=> $stable(cnt_q) && $stable(dir_q) && !entry_q)
  else $error("pwm_timebase: counter moved without a tick or load");

  // A counter within the period moves by one per tick (or wraps to 0).
  a_step_by_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tick && !load && cnt_q < prd_q |=>
      cnt_q == $past(cnt_q) + CNT_ONE || cnt_q == $past(cnt_q) - CNT_ONE)
  else $error("pwm_timebase: counter jumped inside the period");

  // In up-down mode 0 is up and the period is down.
  a_updown_turns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry_q && mode_i == pwm_pkg::MODE_UPDOWN && $stable(mode_i) && cnt_q == CNT_ZERO
      |-> dir_q == pwm_pkg::DIR_UP)
  else $error("pwm_timebase: 0 entered with direction down in up-down mode");

  // The prescaler never runs past its limit while enabled and unchanged.
  a_presc_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i && $stable(prescale_i) && $past(en_i) |-> presc_q <= prescale_i)
  else $error("pwm_timebase: prescaler past its limit");

  // The active period changes only at a zero event, in immediate mode, and
  // never while locked.
  a_prd_load_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prd_d != prd_q |-> !lock_i && (prd_imm_i || zero))
  else $error("pwm_timebase: active period changed outside its boundary");
  // verilog_format: on
`endif

endmodule
