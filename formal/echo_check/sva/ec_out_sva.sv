// Concurrent assertions of ec_out_ports, bound into every instance: the
// output properties of the proof (the pins change only on a write or to
// SAFE_OUT, taking a request two cycles after it is presented: commit
// registers, then copies; the vote), from the ports and the three copies.
module ec_out_sva (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     we_i,
    input logic             [ec_pkg::OUT_IDX_W-1:0] idx_i,
    input ec_pkg::data_t                            data_i,
    input logic                                     safe_i,
    input ec_pkg::out_vec_t                         out_i,
    input ec_pkg::out_vec_t                         copy0_i,
    input ec_pkg::out_vec_t                         copy1_i,
    input ec_pkg::out_vec_t                         copy2_i,
    input ec_pkg::out_vec_t                         safe_out_i
);

  // Set by a bench, through a hierarchical reference, while more than one
  // copy may hold an upset; nothing in the design writes it. A single upset
  // in one copy is masked and leaves every property below true.
  bit                                    upset_expected = 1'b0;

  // A reset has been applied (from the shared counter module below).
  logic                                  reset_seen_q;

  // The request presented in the cycle before, as the commit registers
  // hold it (SAFE_OUT out of reset).
  logic                                  req_safe_q;
  logic                                  req_we_q;
  logic          [ec_pkg::OUT_IDX_W-1:0] req_idx_q;
  ec_pkg::data_t                         req_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_safe_q <= 1'b1;
      req_we_q   <= 1'b0;
      req_idx_q  <= '0;
      req_data_q <= '0;
    end else begin
      req_safe_q <= safe_i;
      req_we_q   <= we_i;
      req_idx_q  <= idx_i;
      req_data_q <= data_i;
    end
  end

  // The pins one cycle on, from that request: SAFE_OUT over a write over
  // hold.
  ec_pkg::out_vec_t out_next;
  ec_pkg::out_vec_t majority;

  always_comb begin
    out_next = out_i;
    if (req_safe_q) begin
      out_next = safe_out_i;
    end else if (req_we_q) begin
      out_next[req_idx_q] = req_data_q;
    end
  end

  // Bitwise two-of-three majority of the copies, written here.
  assign majority = (copy0_i & copy1_i) | (copy0_i & copy2_i) | (copy1_i & copy2_i);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !reset_seen_q || upset_expected);

  // verilog_format: off
  a_out_next :
  assert property (1'b1 |=> out_i == $past(out_next))
  else $error("a_out_next: pins moved other than by a write or to SAFE_OUT");

  a_out_safe_next :
  assert property (safe_i |=> ##1 out_i == safe_out_i)
  else $error("a_out_safe_next: pins not SAFE_OUT two cycles after safe_i");

  a_out_hold :
  assert property (!req_safe_q && !req_we_q |=> $stable(out_i))
  else $error("a_out_hold: pins moved without a write");

  a_out_vote :
  assert property (out_i == majority)
  else $error("a_out_vote: pins differ from the majority of the copies");
  // verilog_format: on

  // Reset drives the pins safe without waiting for an edge.
  a_out_reset_safe :
  assert property (@(posedge clk_i) !rst_ni |-> out_i == safe_out_i)
  else $error("a_out_reset_safe: pins not SAFE_OUT in reset");

  // ---------------------------------------------------------------------------
  // Evaluation counts
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_WRITE = 0;
  localparam int unsigned COUNT_SAFE = 1;
  localparam int unsigned COUNT_SAFE_OVER_WRITE = 2;
  localparam int unsigned COUNT_COPY_DIFFERS = 3;
  localparam int unsigned NUM_COUNTS = 4;

  logic        [NUM_COUNTS-1:0] count_events;
  int unsigned                  checked_cycles;
  int unsigned                  disabled_cycles;
  int unsigned                  counts          [NUM_COUNTS];

  assign count_events[COUNT_WRITE] = req_we_q && !req_safe_q;
  assign count_events[COUNT_SAFE] = req_safe_q;
  assign count_events[COUNT_SAFE_OVER_WRITE] = req_safe_q && req_we_q;
  assign count_events[COUNT_COPY_DIFFERS] = (copy0_i != copy1_i) || (copy1_i != copy2_i);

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
        "COVER sva %m: %0d cycles checked, %0d off for an expected upset, %0d writes, %0d safe cycles (%0d over a write), %0d cycles with a copy differing",
        checked_cycles, disabled_cycles, counts[COUNT_WRITE], counts[COUNT_SAFE],
        counts[COUNT_SAFE_OVER_WRITE], counts[COUNT_COPY_DIFFERS]);
  end

endmodule
