// Proof harness of the whole pwm block (default CFG, or the wide one with
// PWM_FORMAL_CFG_WIDE): free bus requests, trip and sync inputs in every
// cycle, so every register program and trip sequence is covered; the
// shoot-through checker watches the pins, after the asynchronous gate.
`ifdef PWM_FORMAL_CFG_WIDE
`define PWM_FORMAL_CFG pwm_top_formal_pkg::CFG_WIDE
`else
`define PWM_FORMAL_CFG pwm_pkg::PWM_CFG_DEFAULT
`endif

module pwm_top_formal #(
    parameter pwm_pkg::pwm_cfg_t CFG = `PWM_FORMAL_CFG
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input cmn_pkg::reg_req_t                    reg_req_i,
    input logic              [CFG.num_trip-1:0] trip_i,
    input logic                                 sync_i
);

  cmn_pkg::reg_rsp_t                        reg_rsp;
  logic                                     sync_out;
  logic              [      CFG.num_ch-1:0] pwm_hi;
  logic              [      CFG.num_ch-1:0] pwm_lo;
  logic              [pwm_pkg::NUM_SOC-1:0] soc;
  logic                                     irq;

  pwm #(
      .CFG(CFG)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(reg_rsp),
      .trip_i   (trip_i),
      .sync_i   (sync_i),
      .sync_o   (sync_out),
      .pwm_hi_o (pwm_hi),
      .pwm_lo_o (pwm_lo),
      .soc_o    (soc),
      .irq_o    (irq)
  );

  pwm_shoot_through_check #(
      .NUM_CH  (CFG.num_ch),
      .MIN_DEAD(CFG.min_dead)
  ) u_check (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .hi_i  (pwm_hi),
      .lo_i  (pwm_lo)
  );

  // Formal-only first-cycle marker: the proof starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      m_start_in_reset : assume (!rst_ni);
    end
  end

`ifdef PWM_FORMAL_COVER
  // For the covers only: interrupts enabled for the interlock error of
  // channel 0 alone, so a raised interrupt shows a suppression there.
  localparam logic [31:0] ILK0_ONLY = 32'h1 << pwm_pkg::ST_ILK_LSB;
  always_comb begin
    if (reg_req_i.valid && reg_req_i.write && reg_req_i.addr[11:2] == pwm_pkg::REG_IRQ_EN[11:2]) begin
      m_irq_en_ilk0_only : assume ((reg_req_i.wdata & ~ILK0_ONLY) == '0);
    end
  end

  logic hi_q;
  logic lo_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_q <= 1'b0;
      lo_q <= 1'b0;
    end else begin
      hi_q <= pwm_hi[0];
      lo_q <= pwm_lo[0];
    end
  end

  c_high_side_on :
  cover property (@(posedge clk_i) rst_ni && pwm_hi[0]);
  c_low_side_on :
  cover property (@(posedge clk_i) rst_ni && pwm_lo[0]);
  c_high_off_after_on :
  cover property (@(posedge clk_i) rst_ni && hi_q && !pwm_hi[0]);
  c_low_off_after_on :
  cover property (@(posedge clk_i) rst_ni && lo_q && !pwm_lo[0]);
  c_suppression_interrupt :
  cover property (@(posedge clk_i) rst_ni && irq);
`endif

endmodule
