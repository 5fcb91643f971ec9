// Concurrent assertions of ec_switch_ctrl, bound into every instance: the
// switch timeline of the proof (capture in cycle 0, four drain cycles, load
// in cycle 5, ack from cycle 6 until valid is sampled low, one cycle of ack
// when valid fell before it) and the captured fields, from the ports alone.
module ec_switch_sva (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        req_valid_i,
    input logic        req_bank_i,
    input ec_pkg::pc_t req_entry_pc_i,
    input logic        req_clear_i,
    input logic        ack_i,
    input logic        fetch_stop_i,
    input logic        load_i,
    input ec_pkg::pc_t load_pc_i,
    input logic        load_bank_i,
    input logic        clear_i,
    input logic        pending_i,
    input logic        pending_bank_i,
    input logic        started_i
);

  // Set by a bench, through a hierarchical reference, while it forces an
  // upset into this controller and until a reset; nothing in the design
  // writes it.
  bit   upset_expected = 1'b0;

  // A reset has been applied (from the shared counter module below).
  logic reset_seen_q;

  // Cycle 0 of a switch: valid sampled high while neither pending nor
  // acknowledging (the controller is idle).
  logic capture;
  assign capture = req_valid_i && !pending_i && !ack_i;

  // The fields as captured in cycle 0, and valid sampled low since then.
  logic        cap_bank_q;
  ec_pkg::pc_t cap_entry_pc_q;
  logic        cap_clear_q;
  logic        released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_bank_q     <= 1'b0;
      cap_entry_pc_q <= '0;
      cap_clear_q    <= 1'b0;
      released_q     <= 1'b0;
    end else if (capture) begin
      cap_bank_q     <= req_bank_i;
      cap_entry_pc_q <= req_entry_pc_i;
      cap_clear_q    <= req_clear_i;
      released_q     <= 1'b0;
    end else if (pending_i && !req_valid_i) begin
      released_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen_q || upset_expected);

  // verilog_format: off
  a_sw_timeline :
  assert property (capture |=>
      (pending_i && fetch_stop_i && !load_i && !ack_i) [* 4]
      ##1 (pending_i && fetch_stop_i && load_i && !ack_i)
      ##1 (ack_i && !load_i && !pending_i))
  else $error("a_sw_timeline: capture not followed by drain 1-4, load 5, ack 6");

  a_sw_load_after_capture :
  assert property (load_i |-> $past(capture, 5))
  else $error("a_sw_load_after_capture: load without a capture five cycles before");

  // Fields ignored while pending: the load and the guard see cycle 0's.
  a_sw_fields_held :
  assert property (pending_i |-> load_pc_i == cap_entry_pc_q && load_bank_i == cap_bank_q &&
                                 pending_bank_i == cap_bank_q)
  else $error("a_sw_fields_held: fields differ from those captured");

  a_sw_clear_at_load :
  assert property (clear_i == (load_i && cap_clear_q))
  else $error("a_sw_clear_at_load: clear %0b, load %0b, captured clear %0b", $sampled(clear_i),
              $sampled(load_i), $sampled(cap_clear_q));

  // Ack holds while valid stays high, falls once valid is sampled low, and
  // lasts one cycle when valid fell before it.
  a_sw_ack_held :
  assert property (ack_i && req_valid_i && !released_q |=> ack_i)
  else $error("a_sw_ack_held: ack fell while valid was high");

  a_sw_ack_released :
  assert property (ack_i && !req_valid_i |=> !ack_i)
  else $error("a_sw_ack_released: ack held after valid was sampled low");

  a_sw_ack_one_cycle :
  assert property (ack_i && released_q |=> !ack_i)
  else $error("a_sw_ack_one_cycle: ack held although valid fell before it");

  a_sw_ack_after_load :
  assert property ($rose(ack_i) |-> $past(load_i))
  else $error("a_sw_ack_after_load: ack rose without a load");

  a_sw_fetch_stop :
  assert property (fetch_stop_i == (!started_i || pending_i))
  else $error("a_sw_fetch_stop: fetch stop %0b, started %0b, pending %0b", $sampled(fetch_stop_i),
              $sampled(started_i), $sampled(pending_i));

  a_sw_started :
  assert property ((started_i |=> started_i) and ($rose(started_i) |-> $past(load_i)))
  else $error("a_sw_started: started fell, or rose without a load");
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Evaluation counts
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_CAPTURE = 0;
  localparam int unsigned COUNT_HELD = 1;
  localparam int unsigned COUNT_ONE_CYCLE = 2;
  localparam int unsigned COUNT_CHANGED = 3;
  localparam int unsigned NUM_COUNTS = 4;

  logic        [NUM_COUNTS-1:0] count_events;
  int unsigned                  checked_cycles;
  int unsigned                  disabled_cycles;
  int unsigned                  counts          [NUM_COUNTS];

  assign count_events[COUNT_CAPTURE] = capture;
  assign count_events[COUNT_HELD] = ack_i && req_valid_i && !released_q;
  assign count_events[COUNT_ONE_CYCLE] = ack_i && released_q;
  assign count_events[COUNT_CHANGED] = pending_i &&
      (req_bank_i != cap_bank_q || req_entry_pc_i != cap_entry_pc_q || req_clear_i != cap_clear_q);

  ec_sva_count #(
      .NUM_EVENTS(NUM_COUNTS)
  ) u_count (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .upset_expected_i (upset_expected),
      .events_i         (count_events),
      .checked_cycles_o (checked_cycles),
      .disabled_cycles_o(disabled_cycles),
      .event_counts_o   (counts),
      .reset_seen_o     (reset_seen_q)
  );

  final begin
    $display(
        "COVER sva %m: %0d cycles checked, %0d off for an expected upset, %0d captures, %0d ack cycles held, %0d one-cycle acks, %0d pending cycles with changed fields",
        checked_cycles, disabled_cycles, counts[COUNT_CAPTURE], counts[COUNT_HELD],
        counts[COUNT_ONE_CYCLE], counts[COUNT_CHANGED]);
  end

endmodule
