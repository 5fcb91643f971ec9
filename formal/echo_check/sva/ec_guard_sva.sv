// Concurrent assertions of ec_prog_store, bound into every instance: the
// store guard of the proof (no write reaches a bank either machine runs; a
// write judged at a running or pending bank never lands; an accepted write
// lands at the end of the next cycle; prog_err_o pulses exactly for a dropped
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

  // A reset has been applied (from the shared counter module below), and a
  // clock edge has passed since: from then on the registers below hold what
  // the store's write register holds, whatever the power-up state.
  logic                                reset_seen_q;
  /* verilator lint_off PROCASSINIT */
  logic                                tracking_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // A bank is protected when either machine runs it (once started) or a
  // pending switch will activate it; a write is judged against that in the
  // cycle it is presented and, if accepted, lands at the end of the next.
  logic           [ec_pkg::NBANKS-1:0] bank_active;
  logic           [ec_pkg::NBANKS-1:0] bank_protected;
  logic                                write_drop;
  logic                                write_accept;
  logic                                late_drop;
  // The write accepted in the cycle before, and per bank: the only one that
  // may change a bank at this cycle's closing edge.
  logic                                accepted_valid_q;
  logic           [ec_pkg::NBANKS-1:0] accepted_q;
  logic                                accepted_bank_q;
  ec_pkg::pc_t                         accepted_addr_q;
  ec_pkg::instr_t                      accepted_data_q;

  for (genvar b = 0; b < ec_pkg::NBANKS; b++) begin : gen_protected
    assign bank_active[b] = started_i && (a_bank_i == 1'(b) || b_bank_i == 1'(b));
    assign bank_protected[b] = bank_active[b] || (pending_i && pending_bank_i == 1'(b));
  end

  assign write_drop   = req_valid_i && bank_protected[req_bank_i];
  assign write_accept = req_valid_i && !bank_protected[req_bank_i];

  // No reset, like the store's write register: a write accepted in the
  // cycle before a reset asserts still lands at the first edge in reset,
  // and the bank checks below follow it there. The store requires no
  // request while its reset is low, so from the first edge in reset on
  // nothing is registered.
  always_ff @(posedge clk_i) begin
    tracking_q       <= reset_seen_q;
    accepted_valid_q <= write_accept;
    accepted_bank_q  <= req_bank_i;
    accepted_addr_q  <= req_addr_i;
    accepted_data_q  <= req_data_i;
  end

  // The second check at the write edge: the accepted write's bank has
  // become the bank of either machine once started. It never holds without
  // an upset at the top level; a unit bench may drive it by moving the
  // guard inputs. (The store's other drop, its two bank bits differing,
  // needs an upset inside the store and shows at no port.)
  assign accepted_q = accepted_valid_q ? (ec_pkg::NBANKS'(1) << accepted_bank_q) : '0;
  assign late_drop  = accepted_valid_q && bank_active[accepted_bank_q];

  default clocking cb @(posedge clk_i);
  endclocking

  // verilog_format: off
  // prog_err_o has a reset: its checks stand down in reset.
  a_guard_err_after_drop :
  assert property (disable iff (!rst_ni || !reset_seen_q || upset_expected)
    write_drop || late_drop |=> prog_err_i)
  else $error("a_guard_err_after_drop: dropped write without prog_err_o");

  a_guard_err_only_after_drop :
  assert property (disable iff (!rst_ni || !reset_seen_q || upset_expected)
    !write_drop && !late_drop |=> !prog_err_i)
  else $error("a_guard_err_only_after_drop: prog_err_o without a dropped write");

  // The banks have no reset: their checks hold in reset too, once the
  // registers above follow the store's.
  // A bank either machine runs never changes, even by a write accepted
  // before it became active.
  a_guard_bank0_protected :
  assert property (disable iff (upset_expected) tracking_q && bank_active[0] |=> $stable(bank0_i))
  else $error("a_guard_bank0_protected: a write reached bank 0 while active");

  a_guard_bank1_protected :
  assert property (disable iff (upset_expected) tracking_q && bank_active[1] |=> $stable(bank1_i))
  else $error("a_guard_bank1_protected: a write reached bank 1 while active");

  // A bank changes only at the edge after the cycle that follows an
  // accepted write to it, so a write judged while its bank is pending (or
  // active) never lands.
  a_guard_bank0_only_by_accept :
  assert property (disable iff (upset_expected) tracking_q && !accepted_q[0] |=> $stable(bank0_i))
  else $error("a_guard_bank0_only_by_accept: bank 0 changed without an accepted write");

  a_guard_bank1_only_by_accept :
  assert property (disable iff (upset_expected) tracking_q && !accepted_q[1] |=> $stable(bank1_i))
  else $error("a_guard_bank1_only_by_accept: bank 1 changed without an accepted write");

  // An accepted write lands at the end of the next cycle unless the second
  // check drops it, at the first edge in reset too.
  a_guard_accept_lands :
  assert property (disable iff (upset_expected) tracking_q && accepted_valid_q && !late_drop |=>
      ($past(accepted_bank_q) ? bank1_i[$past(accepted_addr_q)] : bank0_i[$past(accepted_addr_q)])
      == $past(accepted_data_q))
  else $error("a_guard_accept_lands: an accepted write is not in its bank");

  // A block in reset accepts nothing: nothing presented in a reset cycle
  // lands at the end of the next.
  a_guard_reset_nothing_lands :
  assert property (disable iff (upset_expected) tracking_q && !rst_ni |=> ##1
      ($stable(bank0_i) && $stable(bank1_i)))
  else $error("a_guard_reset_nothing_lands: a write presented in reset reached a bank");
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Evaluation counts
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_ACCEPT = 0;
  localparam int unsigned COUNT_DROP_ACTIVE = 1;
  localparam int unsigned COUNT_DROP_PENDING = 2;
  localparam int unsigned COUNT_DROP_LATE = 3;
  localparam int unsigned NUM_COUNTS = 4;

  logic        [NUM_COUNTS-1:0] count_events;
  int unsigned                  checked_cycles;
  int unsigned                  disabled_cycles;
  int unsigned                  counts          [NUM_COUNTS];

  assign count_events[COUNT_ACCEPT] = write_accept;
  assign count_events[COUNT_DROP_ACTIVE] = write_drop && started_i &&
      (req_bank_i == a_bank_i || req_bank_i == b_bank_i);
  assign count_events[COUNT_DROP_PENDING] = write_drop && pending_i && req_bank_i == pending_bank_i;
  assign count_events[COUNT_DROP_LATE] = late_drop;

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
        "COVER sva %m: %0d cycles checked, %0d off for an expected upset, %0d writes accepted, %0d dropped at an active bank, %0d dropped at the pending bank, %0d dropped at the second check",
        checked_cycles, disabled_cycles, counts[COUNT_ACCEPT], counts[COUNT_DROP_ACTIVE],
        counts[COUNT_DROP_PENDING], counts[COUNT_DROP_LATE]);
  end

endmodule
