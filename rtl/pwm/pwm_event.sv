// ADC start-of-conversion events: each output matches a counter value and
// direction in the counter's entry cycles and pulses on every (N + 1)-th
// match, one cycle after it.
module pwm_event (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  pwm_pkg::cnt_t     [pwm_pkg::NUM_SOC-1:0] soc_val_i,
    input  pwm_pkg::soc_dir_e [pwm_pkg::NUM_SOC-1:0] soc_dir_i,
    input  pwm_pkg::soc_n_t   [pwm_pkg::NUM_SOC-1:0] soc_n_i,
    input  logic              [pwm_pkg::NUM_SOC-1:0] soc_we_i,
    input  pwm_pkg::cnt_t                            cnt_i,
    input  pwm_pkg::dir_e                            dir_i,
    input  logic                                     entry_i,
    output logic              [pwm_pkg::NUM_SOC-1:0] soc_o,
    output logic              [pwm_pkg::NUM_SOC-1:0] fire_o
);

  localparam pwm_pkg::soc_n_t ECNT_ONE = pwm_pkg::soc_n_t'(1);

  logic [pwm_pkg::NUM_SOC-1:0] match;
  logic [pwm_pkg::NUM_SOC-1:0] fire;
  logic [pwm_pkg::NUM_SOC-1:0] soc_q;
  pwm_pkg::soc_n_t [pwm_pkg::NUM_SOC-1:0] ecnt_q;
  pwm_pkg::soc_n_t [pwm_pkg::NUM_SOC-1:0] ecnt_d;

  for (genvar soc_idx = 0; soc_idx < pwm_pkg::NUM_SOC; soc_idx++) begin : g_soc
    logic dir_ok;
    always_comb begin
      unique case (soc_dir_i[soc_idx])
        pwm_pkg::SOC_UP:     dir_ok = (dir_i == pwm_pkg::DIR_UP);
        pwm_pkg::SOC_DOWN:   dir_ok = (dir_i == pwm_pkg::DIR_DOWN);
        pwm_pkg::SOC_EITHER: dir_ok = 1'b1;
        pwm_pkg::SOC_OFF:    dir_ok = 1'b0;
      endcase
    end
    assign match[soc_idx] = entry_i && dir_ok && (cnt_i == soc_val_i[soc_idx]);
    assign fire[soc_idx] = match[soc_idx] && (ecnt_q[soc_idx] >= soc_n_i[soc_idx]);
    // A write restarts the count so a new prescale starts from its first match.
    assign ecnt_d[soc_idx] = soc_we_i[soc_idx] ? '0 :
                             fire[soc_idx] ? '0 :
                             match[soc_idx] ? ecnt_q[soc_idx] + ECNT_ONE : ecnt_q[soc_idx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecnt_q <= '0;
      soc_q  <= '0;
    end else begin
      ecnt_q <= ecnt_d;
      soc_q  <= fire;
    end
  end

  assign soc_o  = soc_q;
  // The pulse's status bit is set at the same edge as the pulse itself.
  assign fire_o = fire;

`ifndef SYNTHESIS
  // verilog_format: off
  // A pulse follows a match.
  a_pulse_after_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> (soc_q & ~$past(match)) == '0)
  else $error("pwm_event: SOC pulse without a match");
  // verilog_format: on
`endif

endmodule
