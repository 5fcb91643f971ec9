// echo-check run-time switch sequencer: captures a request, drains the pipe
// for four cycles, loads both machines in cycle 5 and acknowledges from
// cycle 6 until valid falls. Two copies run side by side; their whole state
// is compared by the top level.
module ec_switch_ctrl #(
    parameter type cfg_req_t = ec_pkg::cfg_req_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  cfg_req_t               cfg_req_i,
    output logic                   ack_o,
    output logic                   fetch_stop_o,
    output logic                   load_o,
    output ec_pkg::pc_t            load_pc_o,
    output logic                   load_bank_o,
    output logic                   clear_o,
    output logic                   pending_o,
    output logic                   pending_bank_o,
    output logic                   started_o,
    output ec_pkg::switch_status_t status_o
);

  localparam ec_pkg::drain_count_t DRAIN_LAST = ec_pkg::drain_count_t'(ec_pkg::DRAIN_CYCLES - 1);

  localparam ec_pkg::switch_status_t STATUS_RESET = '{
      state: ec_pkg::SW_IDLE,
      drain_count: '0,
      bank: 1'b0,
      entry_pc: '0,
      clear: 1'b0,
      released: 1'b0,
      started: 1'b0
  };

  ec_pkg::switch_status_t status_q;
  ec_pkg::switch_status_t status_d;
  logic                   capture;

  // Cycle 0 of a switch: valid sampled high in IDLE. The fields are taken
  // only here, so later changes on the pins are ignored.
  assign capture = (status_q.state == ec_pkg::SW_IDLE) && cfg_req_i.valid;

  always_comb begin
    status_d = status_q;
    case (status_q.state)
      ec_pkg::SW_IDLE: begin
        if (capture) begin
          status_d.state       = ec_pkg::SW_DRAIN;
          status_d.drain_count = '0;
          status_d.bank        = cfg_req_i.bank;
          status_d.entry_pc    = cfg_req_i.entry_pc;
          status_d.clear       = cfg_req_i.clear;
          status_d.released    = 1'b0;
        end
      end
      // Fixed drain length whatever the pipe holds: it keeps the ack latency
      // constant and lets the last fetched slot retire and resolve.
      ec_pkg::SW_DRAIN: begin
        status_d.released = status_q.released || !cfg_req_i.valid;
        if (status_q.drain_count == DRAIN_LAST) begin
          status_d.state       = ec_pkg::SW_LOAD;
          status_d.drain_count = '0;
        end else begin
          status_d.drain_count = status_q.drain_count + ec_pkg::drain_count_t'(1);
        end
      end
      ec_pkg::SW_LOAD: begin
        status_d.state    = ec_pkg::SW_ACK;
        status_d.started  = 1'b1;
        status_d.released = status_q.released || !cfg_req_i.valid;
      end
      // Four-phase handshake: ack holds until valid is sampled low. A request
      // whose valid fell during the drain or load sees ack for exactly one
      // cycle, even if valid has risen again: that is a new request, taken
      // in IDLE, never one acknowledged without being loaded.
      ec_pkg::SW_ACK: begin
        if (!cfg_req_i.valid || status_q.released) begin
          status_d.state = ec_pkg::SW_IDLE;
        end
      end
      default: begin
        status_d.state = ec_pkg::SW_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= STATUS_RESET;
    end else begin
      status_q <= status_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs: decodes of the registered state only
  // ---------------------------------------------------------------------------
  assign ack_o = status_q.state == ec_pkg::SW_ACK;
  assign load_o = status_q.state == ec_pkg::SW_LOAD;
  assign pending_o = (status_q.state == ec_pkg::SW_DRAIN) || (status_q.state == ec_pkg::SW_LOAD);
  assign fetch_stop_o = !status_q.started || pending_o;
  assign load_pc_o = status_q.entry_pc;
  assign load_bank_o = status_q.bank;
  assign clear_o = load_o && status_q.clear;
  assign pending_bank_o = status_q.bank;
  assign started_o = status_q.started;
  assign status_o = status_q;

`ifndef SYNTHESIS
  // The timeline from capture in cycle 0: fetch stopped through drain
  // (cycles 1-4) and load (cycle 5), ack in cycle 6.
  a_switch_timeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture |=> (pending_o && fetch_stop_o && !load_o && !ack_o) [* 4]
      ##1 (pending_o && fetch_stop_o && load_o && !ack_o)
      ##1 (ack_o && !load_o && !pending_o));

  // Each request loads for exactly one cycle, after four drain cycles.
  a_load_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_o |=> !load_o);

  // verilog_format: off
  a_load_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(load_o) |->
      $past((status_q.state == ec_pkg::SW_DRAIN) && (status_q.drain_count == DRAIN_LAST)));
  // verilog_format: on

  // Captured fields change only at capture.
  // verilog_format: off
  a_fields_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !capture |=> $stable(status_q.bank) && $stable(status_q.entry_pc) && $stable(status_q.clear));
  // verilog_format: on

  // Ack holds while valid is high and falls once valid is sampled low; a
  // request released before ack sees ack for one cycle.
  // verilog_format: off
  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_o && cfg_req_i.valid && !status_q.released |=> ack_o);
  // verilog_format: on

  a_ack_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_o && !cfg_req_i.valid |=> !ack_o);

  a_ack_one_cycle_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_o && status_q.released |=> !ack_o);

  // Ack rises only from a load; started never falls without a reset.
  a_ack_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(ack_o) |-> $past(load_o));

  a_started_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_o |=> started_o);

  // The drain counter runs only in DRAIN.
  a_count_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (status_q.state != ec_pkg::SW_DRAIN) |-> (status_q.drain_count == '0));
`endif

endmodule
