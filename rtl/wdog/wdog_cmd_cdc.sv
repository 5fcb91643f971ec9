// Command channel from the bus domain to the watchdog domain: a toggle
// handshake. The bus side holds the command stable until the watchdog's done
// toggle comes back through the snapshot; the watchdog side captures it once.
module wdog_cmd_cdc (
    // bus domain
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           wr_i,
    input  wdog_pkg::cmd_t cmd_i,
    input  logic           done_i,
    output logic           busy_o,
    // watchdog domain
    input  logic           wdg_clk_i,
    input  logic           wdg_rst_ni,
    output logic           valid_o,
    output wdog_pkg::cmd_t cmd_o,
    output logic           done_o
);

  localparam wdog_pkg::cmd_t CMD_IDLE = '{op: wdog_pkg::OP_NONE, data: '0};

  // -------------------------------------------------------------------------
  // Bus side
  // -------------------------------------------------------------------------
  logic req_q;
  wdog_pkg::cmd_t cmd_q;
  logic send;

  assign busy_o = (req_q != done_i);
  assign send   = wr_i && !busy_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
      cmd_q <= CMD_IDLE;
    end else if (send) begin
      req_q <= !req_q;
      cmd_q <= cmd_i;
    end
  end

  // -------------------------------------------------------------------------
  // Watchdog side
  // -------------------------------------------------------------------------
  logic req_sync;
  logic seen_q;
  logic arrive;
  logic cmd_valid_q;
  wdog_pkg::cmd_t cmd_cap_q;
  logic done_q;

  cmn_sync #(
      .WIDTH      (1),
      .STAGES     (wdog_pkg::SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk_i  (wdg_clk_i),
      .rst_ni (wdg_rst_ni),
      .async_i(req_q),
      .sync_o (req_sync)
  );

  assign arrive = (req_sync != seen_q);

  always_ff @(posedge wdg_clk_i or negedge wdg_rst_ni) begin
    if (!wdg_rst_ni) begin
      seen_q      <= 1'b0;
      cmd_valid_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      seen_q      <= req_sync;
      cmd_valid_q <= arrive;
      done_q      <= done_q ^ cmd_valid_q;
    end
  end

  // The handshake-enable register: it loads the bus domain's command only in
  // the cycle after the synchronized toggle changed, when cmd_q has been
  // stable for at least two watchdog edges.
  always_ff @(posedge wdg_clk_i or negedge wdg_rst_ni) begin
    if (!wdg_rst_ni) begin
      cmd_cap_q <= CMD_IDLE;
    end else if (arrive) begin
      cmd_cap_q <= cmd_q;
    end
  end

  assign valid_o = cmd_valid_q;
  assign cmd_o   = cmd_cap_q;
  assign done_o  = done_q;

`ifndef SYNTHESIS
  // verilog_format: off
  a_cmd_stable_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |=> $stable(cmd_q))
  else $error("wdog_cmd_cdc: the crossing command changed before its done came back");

  // At the capture the sender has not started a newer transfer: its toggle
  // still equals the synchronized one (simulation view of the other domain).
  a_no_newer_transfer :
  assert property (@(posedge wdg_clk_i) disable iff (!wdg_rst_ni) arrive |-> req_q == req_sync)
  else $error("wdog_cmd_cdc: the bus side toggled again before the capture");

  a_valid_one_cycle :
  assert property (@(posedge wdg_clk_i) disable iff (!wdg_rst_ni) cmd_valid_q |=> !cmd_valid_q)
  else $error("wdog_cmd_cdc: a command valid for two cycles");

  a_done_follows_seen :
  assert property (@(posedge wdg_clk_i) disable iff (!wdg_rst_ni)
    (done_q ^ cmd_valid_q) == seen_q)
  else $error("wdog_cmd_cdc: done toggle out of step with the arrivals");
  // verilog_format: on
`endif

endmodule
