// Trigger unit: single shot by register, periodic ticks from a free-running
// timer (no jitter: the timer never waits for a frame), external trigger
// through the synchronizer; accepts a trigger when the block is ready and
// flags the ones that come while it is busy (ignored, never queued).
module snslink_trigger (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   en_i,
    input  snslink_pkg::trig_src_e trig_src_i,
    input  snslink_pkg::tmr_t      period_i,
    input  logic                   start_cmd_i,
    input  logic                   trig_i,
    input  logic                   ready_i,
    output logic                   accept_o,
    output logic                   miss_o
);

  localparam snslink_pkg::tmr_t TMR_ONE = snslink_pkg::tmr_t'(1);

  logic trig_s;
  logic trig_prev_q;
  logic start_q;
  snslink_pkg::tmr_t tmr_q;
  snslink_pkg::tmr_t tmr_d;
  logic run;
  logic tick;
  logic edge_event;
  logic event_any;

  cmn_sync #(
      .WIDTH (1),
      .STAGES(snslink_pkg::SYNC_STAGES)
  ) u_sync_trig (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(trig_i),
      .sync_o (trig_s)
  );

  assign run = en_i && (trig_src_i == snslink_pkg::TRIG_PERIODIC);
  assign tick = run && (tmr_q >= period_i);
  assign tmr_d = (!run || tick) ? '0 : tmr_q + TMR_ONE;
  assign edge_event = (trig_src_i == snslink_pkg::TRIG_EXTERNAL) && trig_s && !trig_prev_q;

  // Events of one cycle make one trigger; without EN they are dropped.
  assign event_any = en_i && (start_q || tick || edge_event);
  assign accept_o = event_any && ready_i;
  assign miss_o = event_any && !ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_prev_q <= 1'b0;
      start_q     <= 1'b0;
      tmr_q       <= '0;
    end else begin
      trig_prev_q <= trig_s;
      start_q     <= start_cmd_i;
      tmr_q       <= tmr_d;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  // While it runs and does not tick, the timer counts up by one a cycle.
  a_timer_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && !tick |=> tmr_q == $past(tmr_q) + TMR_ONE)
  else $error("snslink_trigger: timer did not count by one");

  // Ticks come exactly PERIOD + 1 clocks apart while the timer runs with
  // an unchanged period.
  a_tick_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tick |=> !run || !$stable(period_i) || tmr_q == '0)
  else $error("snslink_trigger: timer not restarted by its tick");
  // verilog_format: on
`endif

endmodule
