// Timing generator and frame sequencer: SCK divider, CPOL and CPHA, chip
// select with setup, hold and gap, the SCK periods of a frame, the sample
// strobes for the sampler and the MOSI slot strobes for the transmitter.
module snslink_timing (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic                  cpol_i,
    input  logic                  cpha_i,
    input  snslink_pkg::div_t     sck_div_i,
    input  snslink_pkg::cs_time_t setup_i,
    input  snslink_pkg::cs_time_t hold_i,
    input  snslink_pkg::cs_time_t gap_i,
    input  snslink_pkg::per_t     periods_i,
    output logic                  sck_o,
    output logic                  cs_no,
    output logic                  sample_o,
    output logic                  tx_next_o,
    output logic                  tx_clear_o,
    output logic                  ready_o
);

  localparam int unsigned CNT_W = snslink_pkg::HALF_W;

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_SETUP = 3'd1,
    ST_LEAD  = 3'd2,  // first half of a period: SCK at not CPOL
    ST_TRAIL = 3'd3,  // second half: SCK back at CPOL
    ST_HOLD  = 3'd4,
    ST_GAP   = 3'd5
  } state_e;

  localparam logic [CNT_W-1:0] CNT_ONE = CNT_W'(1);
  localparam snslink_pkg::per_t PER_ONE = snslink_pkg::per_t'(1);

  state_e state_q;
  state_e state_d;
  logic [CNT_W-1:0] cnt_q;
  logic [CNT_W-1:0] cnt_d;
  snslink_pkg::per_t per_q;
  snslink_pkg::per_t per_d;
  logic sck_q;
  logic cs_nq;
  logic sample_q;
  logic sample_d;
  logic [CNT_W-1:0] half_last;
  logic setup_end;
  logic half_end;
  logic hold_end;
  logic gap_end;
  logic last_period;
  logic accept;
  logic in_frame_d;

  // The last cycle of each state: a half period is H = SCK_DIV + 2 clocks,
  // setup, hold and gap are their field + 1.
  assign half_last = CNT_W'(sck_div_i) + CNT_ONE;
  assign setup_end = (cnt_q == CNT_W'(setup_i));
  assign half_end = (cnt_q == half_last);
  assign hold_end = (cnt_q == CNT_W'(hold_i));
  assign gap_end = (cnt_q == CNT_W'(gap_i));
  assign last_period = (per_q + PER_ONE >= periods_i);

  // A frame may start in IDLE or in the last GAP cycle, so the gap is
  // exactly GAP + 1 clocks when frames follow each other.
  assign ready_o = (state_q == ST_IDLE) || ((state_q == ST_GAP) && gap_end);
  assign accept = start_i && ready_o;

  always_comb begin
    state_d = state_q;
    cnt_d   = cnt_q + CNT_ONE;
    per_d   = per_q;
    case (state_q)
      ST_IDLE: begin
        cnt_d = '0;
      end
      ST_SETUP: begin
        if (setup_end) begin
          state_d = ST_LEAD;
          cnt_d   = '0;
        end
      end
      ST_LEAD: begin
        if (half_end) begin
          state_d = last_period ? ST_HOLD : ST_TRAIL;
          cnt_d   = '0;
        end
      end
      ST_TRAIL: begin
        if (half_end) begin
          state_d = ST_LEAD;
          cnt_d   = '0;
          per_d   = per_q + PER_ONE;
        end
      end
      ST_HOLD: begin
        if (hold_end) begin
          state_d = ST_GAP;
          cnt_d   = '0;
        end
      end
      ST_GAP: begin
        if (gap_end) begin
          state_d = ST_IDLE;
          cnt_d   = '0;
        end
      end
      default: begin
        state_d = ST_IDLE;
        cnt_d   = '0;
      end
    endcase
    if (accept) begin
      state_d = ST_SETUP;
      cnt_d   = '0;
      per_d   = '0;
    end
  end

  // The pins and the sample strobe are registered from the next state, so
  // SCK, CS and the strobe change at the same edge.
  assign in_frame_d = (state_d == ST_SETUP) || (state_d == ST_LEAD) || (state_d == ST_TRAIL) ||
      (state_d == ST_HOLD);
  always_comb begin
    if (cpha_i) begin
      sample_d = (state_q == ST_LEAD) && (state_d != ST_LEAD);
    end else begin
      sample_d = (state_q != ST_LEAD) && (state_d == ST_LEAD);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ST_IDLE;
      cnt_q    <= '0;
      per_q    <= '0;
      sck_q    <= 1'b0;
      cs_nq    <= 1'b1;
      sample_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      cnt_q    <= cnt_d;
      per_q    <= per_d;
      sck_q    <= cpol_i ^ (state_d == ST_LEAD);
      cs_nq    <= !in_frame_d;
      sample_q <= sample_d;
    end
  end

  // MOSI slots: CPHA 0 changes at trailing edges (the last one ends the
  // sequence), CPHA 1 at leading edges and ends with CS high.
  always_comb begin
    if (cpha_i) begin
      tx_next_o  = (state_q == ST_TRAIL) && half_end;
      tx_clear_o = (state_q == ST_HOLD) && hold_end;
    end else begin
      tx_next_o  = (state_q == ST_LEAD) && half_end && !last_period;
      tx_clear_o = (state_q == ST_LEAD) && half_end && last_period;
    end
  end

  assign sck_o    = sck_q;
  assign cs_no    = cs_nq;
  assign sample_o = sample_q;

`ifndef SYNTHESIS
  // One cycle out of reset, so that a past value is a value of operation
  // (SCK resets to 0, whatever cpol_i is during the reset).
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // verilog_format: off
  // CS is low exactly in SETUP, LEAD, TRAIL and HOLD.
  a_cs_follows_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cs_nq == !(state_q == ST_SETUP || state_q == ST_LEAD || state_q == ST_TRAIL ||
               state_q == ST_HOLD))
  else $error("snslink_timing: CS does not match the state");

  // SCK leaves its idle level only in LEAD, so only with CS low.
  a_sck_active_only_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_valid_q && sck_q != $past(cpol_i) |-> state_q == ST_LEAD && !cs_nq)
  else $error("snslink_timing: SCK active outside a period");

  // A count never passes the last cycle of its state.
  a_half_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == ST_LEAD || state_q == ST_TRAIL) && $stable(sck_div_i) |-> cnt_q <= half_last)
  else $error("snslink_timing: half-period count past its end");

  // A start outside IDLE and the last GAP cycle is ignored.
  a_start_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && !ready_o && state_q != ST_GAP |=> state_q != ST_SETUP || $past(state_q) == ST_SETUP)
  else $error("snslink_timing: a start was taken while busy");

  // The strobes of MOSI never coincide.
  a_tx_strobes_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tx_next_o && tx_clear_o))
  else $error("snslink_timing: MOSI next and clear together");
  // verilog_format: on
`endif

endmodule
