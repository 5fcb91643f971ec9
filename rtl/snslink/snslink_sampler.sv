// MISO sampler: the pin through the synchronizer, each sample taken D + 1
// clocks after its SCK edge (a delay line of the sample strobe), start-bit
// search with timeout, data-bit index, the frame's SCK period count and
// the last-bit strobe.
module snslink_sampler (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               miso_i,
    input  logic               start_i,
    input  logic               sample_i,
    input  logic               timing_ready_i,
    input  snslink_pkg::comp_t comp_i,
    input  snslink_pkg::len_t  rx_len_i,
    input  logic               start_en_i,
    input  logic               start_pol_i,
    input  snslink_pkg::tmo_t  start_tmo_i,
    output logic               bit_valid_o,
    output logic               bit_o,
    output snslink_pkg::len_t  idx_o,
    output logic               last_o,
    output logic               timeout_o,
    output snslink_pkg::per_t  periods_o,
    output logic               rx_free_o
);

  // Tap D + 1 of the line is the strobe of the cycle S + D + 2, in which
  // the synchronizer shows the pin as sampled at the end of S + D.
  localparam int unsigned LINE_W = snslink_pkg::COMP_MAX + 2;
  localparam int unsigned TAP_W = snslink_pkg::COMP_W + 1;
  localparam logic [TAP_W-1:0] TAP_ONE = TAP_W'(1);
  localparam logic [LINE_W-1:0] LINE_ONE = LINE_W'(1);
  localparam logic [LINE_W-1:0] LINE_TWO = LINE_W'(2);
  localparam snslink_pkg::per_t PER_ONE = snslink_pkg::per_t'(1);
  localparam snslink_pkg::len_t LEN_ONE = snslink_pkg::len_t'(1);

  logic miso_s;
  logic [LINE_W-1:0] line_q;
  logic strobe;
  logic take;
  logic pending_q;
  logic found_q;
  logic timeout_q;
  logic prev_q;
  snslink_pkg::per_t count_q;
  snslink_pkg::len_t idx_q;
  snslink_pkg::per_t periods_q;
  snslink_pkg::per_t window;
  snslink_pkg::per_t rx_len_per;
  logic data_phase;
  logic searching;
  logic is_start;
  logic window_end;
  logic last_data;
  logic last_timeout;
  logic [LINE_W-1:0] tap_mask;
  logic in_flight;
  logic orphan;

  cmn_sync #(
      .WIDTH (1),
      .STAGES(snslink_pkg::SYNC_STAGES)
  ) u_sync_miso (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(miso_i),
      .sync_o (miso_s)
  );

  assign strobe = line_q[TAP_W'(comp_i)+TAP_ONE];
  assign take = strobe && pending_q;

  // WS = START_TMO + 1 samples may hold the start bit.
  assign window = snslink_pkg::per_t'(start_tmo_i) + PER_ONE;
  assign rx_len_per = snslink_pkg::per_t'(rx_len_i);

  assign data_phase = !start_en_i || found_q;
  assign searching = start_en_i && !found_q && !timeout_q;
  // The start bit follows at least one sample at the other level.
  assign is_start = searching && (count_q != '0) && (count_q < window) &&
      (miso_s == start_pol_i) && (prev_q != start_pol_i);
  assign window_end = searching && !is_start && (count_q + PER_ONE >= window);

  assign bit_valid_o = take && data_phase;
  assign bit_o = miso_s;
  assign idx_o = idx_q;
  assign last_data = bit_valid_o && (idx_q + LEN_ONE >= rx_len_i);
  assign last_timeout = take && timeout_q && (count_q + PER_ONE >= window + rx_len_per);
  // A frame whose last sample can no longer come (its SCK periods are
  // over and no sample strobe is on its way: reachable only by an upset of
  // the sampler's counters) ends at once with a timeout verdict, so the
  // block never stays busy and the error counter sees it.
  assign tap_mask = (LINE_TWO << comp_i) - LINE_ONE;
  assign in_flight = sample_i || strobe || ((line_q & tap_mask) != '0);
  assign orphan = pending_q && timing_ready_i && !in_flight;

  assign last_o = last_data || last_timeout || orphan;
  assign timeout_o = last_timeout || orphan;

  // Once the last bit is taken, strobes left in the line belong to no
  // sample of the frame; the accept of the next frame clears them.
  assign rx_free_o = !pending_q || last_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q    <= '0;
      pending_q <= 1'b0;
      found_q   <= 1'b0;
      timeout_q <= 1'b0;
      prev_q    <= 1'b0;
      count_q   <= '0;
      idx_q     <= '0;
      periods_q <= '0;
    end else begin
      line_q <= start_i ? '0 : {line_q[LINE_W-2:0], sample_i};
      if (start_i) begin
        pending_q <= 1'b1;
        found_q   <= 1'b0;
        timeout_q <= 1'b0;
        prev_q    <= 1'b0;
        count_q   <= '0;
        idx_q     <= '0;
        periods_q <= start_en_i ? (window + rx_len_per) : rx_len_per;
      end else if (orphan) begin
        pending_q <= 1'b0;
      end else if (take) begin
        prev_q  <= miso_s;
        count_q <= count_q + PER_ONE;
        if (bit_valid_o) begin
          idx_q <= idx_q + LEN_ONE;
        end
        if (is_start) begin
          found_q   <= 1'b1;
          periods_q <= count_q + PER_ONE + rx_len_per;
        end
        if (window_end) begin
          timeout_q <= 1'b1;
        end
        if (last_o) begin
          pending_q <= 1'b0;
        end
      end
    end
  end

  assign periods_o = periods_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // A frame's data bits never pass its length.
  a_idx_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_q && $stable(rx_len_i) |-> idx_q < rx_len_i)
  else $error("snslink_sampler: data-bit index past the frame length");

  // Start found and timeout exclude each other.
  a_found_or_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(found_q && timeout_q))
  else $error("snslink_sampler: start bit found and timeout together");

  // A timeout ends only a start-bit frame, and a frame never loses its
  // last sample in operation without an upset.
  a_timeout_needs_start_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |-> start_en_i)
  else $error("snslink_sampler: timeout without start-bit mode");

  a_no_orphan_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !orphan)
  else $error("snslink_sampler: a frame ended without its last sample (upset?)");
  // verilog_format: on
`endif

endmodule
