// Heartbeat monitor: the controller toggles hb_i; a time without a toggle
// longer than HB_TIMEOUT is a detection (its only effect turns switches off).
module brake_heartbeat (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             hb_i,
    input  brake_pkg::time_t timeout_i,
    output logic             hb_o,
    output logic             fault_o
);

  logic             hb_sync;
  logic             hb_d_q;
  logic             edge_seen;
  brake_pkg::time_t hcnt_q;

  cmn_sync #(
      .WIDTH      (1),
      .STAGES     (brake_pkg::SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(hb_i),
      .sync_o (hb_sync)
  );

  assign edge_seen = (hb_sync != hb_d_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hb_d_q <= 1'b0;
      hcnt_q <= '0;
    end else begin
      hb_d_q <= hb_sync;
      if (edge_seen) begin
        hcnt_q <= '0;
      end else if (hcnt_q != brake_pkg::TIME_MAX) begin
        hcnt_q <= hcnt_q + 1'b1;
      end
    end
  end

  assign hb_o    = hb_sync;
  assign fault_o = !edge_seen && (hcnt_q >= timeout_i);

`ifndef SYNTHESIS
  // verilog_format: off
  a_edge_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_seen |=> hcnt_q == '0)
  else $error("brake_heartbeat: timer not restarted by a toggle");

  // verilog_format: on

  // The heartbeat rule checked from cycle stamps, not from the counter:
  // after an edge in cycle e, HB_TIMEOUT quiet cycles pass and e + HB + 1
  // is a fault if it has no edge; reset counts as an edge in cycle -1.
  // edge_at_q is the cycle after the last edge.
  longint unsigned cycle_q;
  longint unsigned edge_at_q;
  logic            hb_seen_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q   <= '0;
      edge_at_q <= '0;
      hb_seen_q <= 1'b0;
    end else begin
      cycle_q   <= cycle_q + 1'b1;
      hb_seen_q <= hb_o;
      if (hb_o != hb_seen_q) begin
        edge_at_q <= cycle_q + 1'b1;
      end
    end
  end

  // verilog_format: off
  a_fault_after_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_o == ((hb_o == hb_seen_q) && (cycle_q - edge_at_q >= 64'(timeout_i))))
  else $error("brake_heartbeat: fault not exactly HB_TIMEOUT + 1 cycles after an edge");
  // verilog_format: on
`endif

endmodule
