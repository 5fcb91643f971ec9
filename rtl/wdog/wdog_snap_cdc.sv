// Snapshot channel from the watchdog domain to the bus domain: a toggle
// handshake that runs continuously. The watchdog side holds each snapshot
// stable until the bus acknowledges it; the bus side keeps it as the mirror.
module wdog_snap_cdc (
    // watchdog domain
    input  logic            wdg_clk_i,
    input  logic            wdg_rst_ni,
    input  wdog_pkg::snap_t data_i,
    output logic            take_o,
    // bus domain
    input  logic            clk_i,
    input  logic            rst_ni,
    output wdog_pkg::snap_t data_o,
    output logic            new_o,
    output logic            valid_o
);

  // -------------------------------------------------------------------------
  // Watchdog side
  // -------------------------------------------------------------------------
  logic ack_q;
  logic ack_sync;
  logic req_q;
  wdog_pkg::snap_t snap_q;
  logic take;

  cmn_sync #(
      .WIDTH      (1),
      .STAGES     (wdog_pkg::SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk_i  (wdg_clk_i),
      .rst_ni (wdg_rst_ni),
      .async_i(ack_q),
      .sync_o (ack_sync)
  );

  // The previous snapshot is acknowledged: take the next one.
  assign take = (ack_sync == req_q);

  always_ff @(posedge wdg_clk_i or negedge wdg_rst_ni) begin
    if (!wdg_rst_ni) begin
      req_q  <= 1'b0;
      snap_q <= '0;
    end else if (take) begin
      req_q  <= !req_q;
      snap_q <= data_i;
    end
  end

  assign take_o = take;

  // -------------------------------------------------------------------------
  // Bus side
  // -------------------------------------------------------------------------
  logic req_sync;
  logic arrive;
  wdog_pkg::snap_t mirror_q;
  logic new_q;
  logic valid_q;

  cmn_sync #(
      .WIDTH      (1),
      .STAGES     (wdog_pkg::SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(req_q),
      .sync_o (req_sync)
  );

  assign arrive = (req_sync != ack_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q   <= 1'b0;
      new_q   <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      ack_q   <= req_sync;
      new_q   <= arrive;
      valid_q <= valid_q || arrive;
    end
  end

  // The handshake-enable register: it loads the watchdog domain's snapshot
  // only in the cycle after the synchronized toggle changed, when snap_q has
  // been stable for at least two bus edges; it holds a whole snapshot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mirror_q <= '0;
    end else if (arrive) begin
      mirror_q <= snap_q;
    end
  end

  assign data_o  = mirror_q;
  assign new_o   = new_q;
  assign valid_o = valid_q;

`ifndef SYNTHESIS
  // verilog_format: off
  a_snap_stable_until_ack :
  assert property (@(posedge wdg_clk_i) disable iff (!wdg_rst_ni) !take |=> $stable(snap_q))
  else $error("wdog_snap_cdc: the snapshot changed before its acknowledge");

  // At the mirror load the watchdog side has not taken a newer snapshot:
  // its toggle still equals the synchronized one (simulation view).
  a_no_newer_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> req_q == req_sync)
  else $error("wdog_snap_cdc: the watchdog side took a snapshot before the mirror load");

  a_new_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_q |=> !new_q)
  else $error("wdog_snap_cdc: a snapshot arrival lasting two cycles");

  a_valid_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |=> valid_q)
  else $error("wdog_snap_cdc: the snapshot-valid flag fell without a reset");
  // verilog_format: on
`endif

endmodule
