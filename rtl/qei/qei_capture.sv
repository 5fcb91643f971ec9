// Edge-period capture: a 16-bit timer ticking every 2^k clocks measures the
// time between every 2^m-th count; it saturates with an overflow flag and
// records a direction change within the measurement.
module qei_capture (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        count_up_i,
    input  logic        count_dn_i,
    input  logic        dir_chg_i,
    input  logic        enable_i,
    input  logic [ 2:0] clk_ps_i,
    input  logic [ 3:0] edge_ps_i,
    output logic [31:0] cap_o,
    output logic        capture_o,
    output logic        overflow_o
);

  localparam qei_pkg::cap_tmr_t TMR_FULL = '1;

  logic              [ qei_pkg::CAP_PRE_W-1:0] pre_q;
  logic              [qei_pkg::CAP_EDGE_W-1:0] edges_q;
  qei_pkg::cap_tmr_t                           tmr_q;
  logic                                        ovf_q;
  logic                                        dchg_q;
  qei_pkg::cap_t                               cap_q;

  logic              [ qei_pkg::CAP_PRE_W-1:0] clk_mask;
  logic              [qei_pkg::CAP_EDGE_W-1:0] edge_mask;
  logic                                        tick;
  logic                                        sat;
  logic                                        capture;

  // 2^k - 1 and 2^m - 1: the low k (m) bits set.
  assign clk_mask = ~({qei_pkg::CAP_PRE_W{1'b1}} << clk_ps_i);
  assign edge_mask = ~({qei_pkg::CAP_EDGE_W{1'b1}} << edge_ps_i);
  assign tick = enable_i && ((pre_q & clk_mask) == clk_mask);
  assign sat = tick && (tmr_q == TMR_FULL);
  assign capture = enable_i && (count_up_i || count_dn_i) && ((edges_q & edge_mask) == edge_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q   <= '0;
      edges_q <= '0;
      tmr_q   <= '0;
      ovf_q   <= 1'b0;
      dchg_q  <= 1'b0;
    end else if (!enable_i || capture) begin
      pre_q   <= '0;
      edges_q <= '0;
      tmr_q   <= '0;
      ovf_q   <= 1'b0;
      dchg_q  <= 1'b0;
    end else begin
      if (tick) begin
        pre_q <= '0;
        tmr_q <= sat ? tmr_q : tmr_q + 1'b1;
      end else begin
        pre_q <= pre_q + 1'b1;
      end
      ovf_q <= ovf_q || sat;
      if (count_up_i || count_dn_i) begin
        edges_q <= edges_q + 1'b1;
      end
      dchg_q <= dchg_q || dir_chg_i;
    end
  end

  // The capture cycle's own tick belongs to the closing measurement.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q <= '0;
    end else if (capture) begin
      cap_q.period <= (tick && !sat) ? tmr_q + 1'b1 : tmr_q;
      cap_q.ovf    <= ovf_q || sat;
      cap_q.dir_chg <= dchg_q || dir_chg_i;
    end
  end

  assign cap_o      = cap_q;
  assign capture_o  = capture;
  assign overflow_o = sat && !ovf_q;

`ifndef SYNTHESIS
  a_reserved_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_q.reserved == '0)
  else $error("qei_capture: reserved bits of CAP set");

  a_saturated_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enable_i && !capture && tmr_q == TMR_FULL |=> tmr_q == TMR_FULL)
  else $error("qei_capture: timer wrapped past its full value");

  a_overflow_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_o && !capture |=> !overflow_o)
  else $error("qei_capture: overflow event twice in one measurement");

  a_disabled_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !enable_i |=> tmr_q == '0 && edges_q == '0 && !ovf_q)
  else $error("qei_capture: timer ran while disabled");
`endif

endmodule
