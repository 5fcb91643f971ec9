// One channel's view of both brake commands: its own synchronizers and
// filters for command A and command B, release and engage decodes, and the
// discrepancy timer of this view.
module brake_cmd_in #(
    parameter brake_pkg::brake_cfg_t CFG = brake_pkg::BRAKE_CFG_DEFAULT
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic             [brake_pkg::NUM_CH-1:0] cmd_i,
    input  brake_pkg::time_t                         disc_time_i,
    output logic             [brake_pkg::NUM_CH-1:0] cmd_o,
    output logic                                     release_o,
    output logic                                     engage_o,
    output logic                                     disc_fault_o
);

  logic             [brake_pkg::NUM_CH-1:0] cmd_sync;
  logic             [brake_pkg::NUM_CH-1:0] cmd_filt;
  logic                                     disc;
  brake_pkg::time_t                         dcnt_q;

  // Both pins enter this channel's domain through synchronizers of its own.
  for (genvar cmd_idx = 0; cmd_idx < brake_pkg::NUM_CH; cmd_idx++) begin : g_sync
    cmn_sync #(
        .WIDTH      (1),
        .STAGES     (brake_pkg::SYNC_STAGES),
        .RESET_VALUE(1'b0)
    ) u_sync (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .async_i(cmd_i[cmd_idx]),
        .sync_o (cmd_sync[cmd_idx])
    );
  end

  for (genvar cmd_idx = 0; cmd_idx < brake_pkg::NUM_CH; cmd_idx++) begin : g_filter
    brake_filter #(
        .LEN(CFG.cmd_filt)
    ) u_filter (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .sample_i(cmd_sync[cmd_idx]),
        .level_o (cmd_filt[cmd_idx])
    );
  end

  assign disc = (cmd_filt[brake_pkg::CH_A] != cmd_filt[brake_pkg::CH_B]);

  // Saturating, so a discrepancy longer than the counter stays detected;
  // keep stops synthesis from merging it with the other view's twin.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dcnt_q <= '0;
    end else if (!disc) begin
      dcnt_q <= '0;
    end else if (dcnt_q != brake_pkg::TIME_MAX) begin
      dcnt_q <= dcnt_q + 1'b1;
    end
  end

  assign cmd_o        = cmd_filt;
  assign release_o    = cmd_filt[brake_pkg::CH_A] && cmd_filt[brake_pkg::CH_B];
  assign engage_o     = !cmd_filt[brake_pkg::CH_A] && !cmd_filt[brake_pkg::CH_B];
  assign disc_fault_o = disc && (dcnt_q >= disc_time_i);

`ifndef SYNTHESIS
  // The discrepancy rule checked from cycle stamps, not from the counter:
  // a discrepancy that began in cycle s is a fault from s + DISC_TIME on,
  // and never earlier. agree_at_q is the cycle after the last agreement.
  longint unsigned cycle_q;
  longint unsigned agree_at_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q    <= '0;
      agree_at_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (cmd_o[brake_pkg::CH_A] == cmd_o[brake_pkg::CH_B]) begin
        agree_at_q <= cycle_q + 1'b1;
      end
    end
  end

  // verilog_format: off
  a_disc_fault_at_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disc_fault_o == ((cmd_o[brake_pkg::CH_A] != cmd_o[brake_pkg::CH_B]) &&
                     (cycle_q - agree_at_q >= 64'(disc_time_i))))
  else $error("brake_cmd_in: discrepancy fault not exactly from its DISC_TIME + 1-th cycle");

  a_release_needs_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_o |-> cmd_o[brake_pkg::CH_A] && cmd_o[brake_pkg::CH_B] && !engage_o)
  else $error("brake_cmd_in: release without both commands at release");
  // verilog_format: on
`endif

endmodule
