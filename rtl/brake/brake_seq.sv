// Sequencer of one switch: off, pull-in (full on), hold (channel A full on,
// channel B chopping at the hold duty); owns the switch output register.
// It turns on only from its own view of both commands and its own latch.
module brake_seq #(
    parameter bit CHOP = 1'b0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  release_i,
    input  logic                  kill_i,
    input  logic                  tp_i,
    input  brake_pkg::time_t      pullin_i,
    input  brake_pkg::step_t      hold_step_i,
    input  brake_pkg::duty_t      hold_duty_i,
    output logic                  sw_o,
    output logic                  chop_o,
    output logic                  stable_o,
    output logic                  run_o,
    output brake_pkg::seq_state_e state_o
);

  localparam brake_pkg::phase_t PHASE_LAST = brake_pkg::phase_t'(brake_pkg::CHOP_STEPS - 1);

  brake_pkg::seq_state_e state_q;
  brake_pkg::seq_state_e state_d;
  brake_pkg::time_t      pcnt_q;
  logic                  sw_q;
  logic                  chop_q;
  logic                  stable_q;
  logic                  go;
  logic                  in_pullin;
  logic                  in_hold;
  logic                  stay;
  logic                  chop_on;
  logic                  interval_end;
  logic                  on;

  assign go        = release_i && !kill_i;
  assign in_pullin = (state_q == brake_pkg::SEQ_PULLIN);
  assign in_hold   = (state_q == brake_pkg::SEQ_HOLD);
  assign run_o     = in_pullin || in_hold;

  // The unused encoding (an upset) leads to off, never to a stuck state:
  // the switch stays off and a release still present starts a new pull-in.
  always_comb begin
    state_d = brake_pkg::SEQ_OFF;
    if (go) begin
      case (state_q)
        brake_pkg::SEQ_OFF: state_d = brake_pkg::SEQ_PULLIN;
        brake_pkg::SEQ_PULLIN: begin
          if ({1'b0, pcnt_q} + 1'b1 >= {1'b0, pullin_i}) begin
            state_d = brake_pkg::SEQ_HOLD;
          end else begin
            state_d = brake_pkg::SEQ_PULLIN;
          end
        end
        brake_pkg::SEQ_HOLD: state_d = brake_pkg::SEQ_HOLD;
        default: state_d = brake_pkg::SEQ_OFF;
      endcase
    end
  end

  // The pull-in counter runs only in the pull-in and saturates. The other
  // channel holds a twin of this state; keep stops synthesis from merging.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= brake_pkg::SEQ_OFF;
      pcnt_q  <= '0;
    end else begin
      state_q <= state_d;
      if (go && in_pullin && pcnt_q != brake_pkg::TIME_MAX) begin
        pcnt_q <= pcnt_q + 1'b1;
      end else if (!(go && in_pullin)) begin
        pcnt_q <= '0;
      end
    end
  end

  // Hold chop of the low side: 32 steps of HOLD_STEP clocks, the first
  // HOLD_DUTY of them on; the high side has no chop and these stay 0.
  if (CHOP) begin : g_chop
    brake_pkg::step_t  scnt_q;
    brake_pkg::phase_t phase_q;
    logic              wrap;

    assign stay = go && in_hold;
    assign wrap = ({1'b0, scnt_q} + 1'b1 >= {1'b0, hold_step_i});
    assign chop_on = ({1'b0, phase_q} < hold_duty_i);
    assign interval_end = wrap &&
        (({1'b0, phase_q} + 1'b1 == hold_duty_i) || (phase_q == PHASE_LAST));

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scnt_q  <= '0;
        phase_q <= '0;
      end else if (!stay) begin
        scnt_q  <= '0;
        phase_q <= '0;
      end else if (wrap) begin
        scnt_q <= '0;
        if (phase_q >= PHASE_LAST) begin
          phase_q <= '0;
        end else begin
          phase_q <= phase_q + 1'b1;
        end
      end else begin
        scnt_q <= scnt_q + 1'b1;
      end
    end
  end else begin : g_no_chop
    assign stay         = 1'b0;
    assign chop_on      = 1'b1;
    assign interval_end = 1'b0;
  end

  assign on = go && (in_pullin || (in_hold && chop_on));

  // The switch is a register of its own decode: no gate after it, and off
  // in reset without a clock.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_q     <= 1'b0;
      chop_q   <= 1'b0;
      stable_q <= 1'b0;
    end else begin
      sw_q     <= on && !tp_i;
      chop_q   <= stay;
      stable_q <= stay && interval_end;
    end
  end

  assign sw_o     = sw_q;
  assign chop_o   = chop_q;
  assign stable_o = stable_q;
  assign state_o  = state_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // The switch is on only after a cycle with release and no kill.
  a_on_needs_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 sw_o |-> $past(release_i && !kill_i))
  else $error("brake_seq: switch on without release or with a kill");

  a_kill_turns_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_i |=> !sw_o)
  else $error("brake_seq: switch still on the cycle after a kill");

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {brake_pkg::SEQ_OFF, brake_pkg::SEQ_PULLIN, brake_pkg::SEQ_HOLD})
  else $error("brake_seq: illegal state");

  a_release_starts_in_pullin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == brake_pkg::SEQ_OFF && go |=> state_q == brake_pkg::SEQ_PULLIN)
  else $error("brake_seq: release did not start the pull-in");

  a_chop_only_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 chop_o |-> $past(state_q == brake_pkg::SEQ_HOLD) && CHOP)
  else $error("brake_seq: chop flagged outside the low side's hold");
  // verilog_format: on
`endif

endmodule
