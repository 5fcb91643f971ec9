// Concurrent assertions of ec_prog_store, bound into every instance: the
// store guard of the proof (no write reaches a bank either machine runs or
// a pending switch will activate; prog_err_o pulses exactly for a dropped
// write), from the ports and the two banks' words.
module ec_guard_sva (
    input logic                                                         clk_i,
    input logic                                                         rst_ni,
    input logic                                                         req_valid_i,
    input logic                                                         req_bank_i,
    input ec_pkg::pc_t                                                  req_addr_i,
    input ec_pkg::instr_t                                               req_data_i,
    input logic                                                         a_bank_i,
    input logic                                                         b_bank_i,
    input logic                                                         started_i,
    input logic                                                         pending_i,
    input logic                                                         pending_bank_i,
    input logic                                                         prog_err_i,
    input logic           [ec_pkg::PROG_DEPTH-1:0][ec_pkg::INSTR_W-1:0] bank0_i,
    input logic           [ec_pkg::PROG_DEPTH-1:0][ec_pkg::INSTR_W-1:0] bank1_i
);

  // Set by a bench, through a hierarchical reference, while it forces an
  // upset into the store; nothing in the design writes it.
  bit                                  upset_expected = 1'b0;

  // A reset has been applied (from the shared counter module below).
  logic                                reset_seen_q;

  // A bank is protected when either machine runs it (once started) or a
  // pending switch will activate it; a write is judged against that in the
  // cycle it is presented and, if accepted, lands at the end of the next.
  logic           [ec_pkg::NBANKS-1:0] bank_active;
  logic           [ec_pkg::NBANKS-1:0] bank_protected;
  logic                                write_drop;
  logic                                write_accept;
  logic                                late_drop;
  logic                                accepted_pending_q;
  // The write accepted in the cycle before, per bank: the only one that may
  // change a bank at this cycle's closing edge.
  logic           [ec_pkg::NBANKS-1:0] accepted_q;
  ec_pkg::pc_t                         accepted_addr_q;
  ec_pkg::instr_t                      accepted_data_q;

  for (genvar b = 0; b < ec_pkg::NBANKS; b++) begin : gen_protected
    assign bank_active[b] = started_i && (a_bank_i == 1'(b) || b_bank_i == 1'(b));
    assign bank_protected[b] = bank_active[b] || (pending_i && pending_bank_i == 1'(b));
  end

  assign write_drop   = req_valid_i && bank_protected[req_bank_i];
  assign write_accept = req_valid_i && !bank_protected[req_bank_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q         <= '0;
      accepted_addr_q    <= '0;
      accepted_data_q    <= '0;
      accepted_pending_q <= 1'b0;
    end else begin
      accepted_pending_q <= pending_i;
      accepted_q         <= write_accept ? (ec_pkg::NBANKS'(1) << req_bank_i) : '0;
      accepted_addr_q    <= req_addr_i;
      accepted_data_q    <= req_data_i;
    end
  end

  // The second check at the write edge: the accepted write's bank has
  // become active, or a switch pending at judgement still pends on it. It
  // never holds without an upset at the top level; a unit bench may drive
  // it.
  assign late_drop = (accepted_q != '0) &&
      (bank_active[accepted_q[1]] ||
       (accepted_pending_q && pending_i && pending_bank_i == accepted_q[1]));

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen_q || upset_expected);

  // verilog_format: off
  a_guard_err_after_drop :
  assert property (write_drop || late_drop |=> prog_err_i)
  else $error("a_guard_err_after_drop: dropped write without prog_err_o");

  a_guard_err_only_after_drop :
  assert property (!write_drop && !late_drop |=> !prog_err_i)
  else $error("a_guard_err_only_after_drop: prog_err_o without a dropped write");

  // A bank either machine runs never changes, even by a write accepted
  // before it became active.
  a_guard_bank0_protected :
  assert property (bank_active[0] |=> $stable(bank0_i))
  else $error("a_guard_bank0_protected: a write reached bank 0 while active");

  a_guard_bank1_protected :
  assert property (bank_active[1] |=> $stable(bank1_i))
  else $error("a_guard_bank1_protected: a write reached bank 1 while active");

  // A bank changes only at the edge after the cycle that follows an
  // accepted write to it, so a write judged while its bank is pending (or
  // active) never lands.
  a_guard_bank0_only_by_accept :
  assert property (!accepted_q[0] |=> $stable(bank0_i))
  else $error("a_guard_bank0_only_by_accept: bank 0 changed without an accepted write");

  a_guard_bank1_only_by_accept :
  assert property (!accepted_q[1] |=> $stable(bank1_i))
  else $error("a_guard_bank1_only_by_accept: bank 1 changed without an accepted write");

  a_guard_accept_lands :
  assert property (accepted_q != '0 && !late_drop |=>
      ($past(accepted_q[1]) ? bank1_i[$past(accepted_addr_q)] : bank0_i[$past(accepted_addr_q)])
      == $past(accepted_data_q))
  else $error("a_guard_accept_lands: an accepted write is not in its bank");
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Evaluation counts
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_ACCEPT = 0;
  localparam int unsigned COUNT_DROP_ACTIVE = 1;
  localparam int unsigned COUNT_DROP_PENDING = 2;
  localparam int unsigned NUM_COUNTS = 3;

  logic        [NUM_COUNTS-1:0] count_events;
  int unsigned                  checked_cycles;
  int unsigned                  disabled_cycles;
  int unsigned                  counts          [NUM_COUNTS];

  assign count_events[COUNT_ACCEPT] = write_accept;
  assign count_events[COUNT_DROP_ACTIVE] = write_drop && started_i &&
      (req_bank_i == a_bank_i || req_bank_i == b_bank_i);
  assign count_events[COUNT_DROP_PENDING] = write_drop && pending_i && req_bank_i == pending_bank_i;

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
        "COVER sva %m: %0d cycles checked, %0d off for an expected upset, %0d writes accepted, %0d dropped at an active bank, %0d dropped at the pending bank",
        checked_cycles, disabled_cycles, counts[COUNT_ACCEPT], counts[COUNT_DROP_ACTIVE],
        counts[COUNT_DROP_PENDING]);
  end

endmodule
