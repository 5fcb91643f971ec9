// Readback of one switch: its feedback pin synchronized and filtered, then
// compared with the switch output once the output has been steady for the
// settle time; in the hold chop only at the chop's stable points.
module brake_readback #(
    parameter brake_pkg::brake_cfg_t CFG = brake_pkg::BRAKE_CFG_DEFAULT
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             fb_i,
    input  logic             sw_i,
    input  logic             chop_i,
    input  logic             stable_i,
    input  brake_pkg::time_t settle_i,
    output logic             fb_o,
    output logic             fault_o
);

  logic             fb_sync;
  logic             fb_filt;
  logic             sw_d_q;
  brake_pkg::time_t age_q;
  brake_pkg::time_t age_now;
  logic             change;
  logic             compare;

  cmn_sync #(
      .WIDTH      (1),
      .STAGES     (brake_pkg::SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(fb_i),
      .sync_o (fb_sync)
  );

  brake_filter #(
      .LEN(CFG.fb_filt)
  ) u_filter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .sample_i(fb_sync),
      .level_o (fb_filt)
  );

  // Age of the switch's present value: 0 in the cycle it changed.
  assign change  = (sw_i != sw_d_q);
  assign age_now = change ? '0 : age_q;

  // Twin of the other channel's settle timer; keep prevents a merge.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_d_q <= 1'b0;
      age_q  <= '0;
    end else begin
      sw_d_q <= sw_i;
      if (change) begin
        age_q <= brake_pkg::time_t'(1);
      end else if (age_q != brake_pkg::TIME_MAX) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  assign compare = (age_now >= settle_i) && (!chop_i || stable_i);
  assign fb_o    = fb_filt;
  assign fault_o = compare && (fb_filt != sw_i);

`ifndef SYNTHESIS
  // verilog_format: off
  a_no_fault_while_settling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) change |-> !fault_o || settle_i == '0)
  else $error("brake_readback: compare in the cycle of a switch change");

  // verilog_format: on

  // The readback rule checked from cycle stamps, not from the age counter:
  // a switch value first seen in cycle c is compared from c + SETTLE_TIME
  // on (in the hold chop at stable points only), and a mismatch then is a
  // fault. Reset counts as a change to 0 in the first cycle.
  longint unsigned cycle_q;
  longint unsigned change_at_q;
  longint unsigned held;
  logic            sw_seen_q;
  assign held = (sw_i != sw_seen_q) ? '0 : cycle_q - change_at_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q     <= '0;
      change_at_q <= '0;
      sw_seen_q   <= 1'b0;
    end else begin
      cycle_q   <= cycle_q + 1'b1;
      sw_seen_q <= sw_i;
      if (sw_i != sw_seen_q) begin
        change_at_q <= cycle_q;
      end
    end
  end

  // verilog_format: off
  a_fault_by_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_o == ((held >= 64'(settle_i)) && (!chop_i || stable_i) && (fb_o != sw_i)))
  else $error("brake_readback: fault not as the settle-time rule says");
  // verilog_format: on
`endif

endmodule
