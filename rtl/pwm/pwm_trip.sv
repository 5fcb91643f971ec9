// Trip zones, synchronized path: every trip pin through the synchronizer and
// a length filter; one-shot latch (until software clears it) and
// cycle-by-cycle latch (released at a zero event); software force.
module pwm_trip #(
    parameter int unsigned NUM_TRIP = 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic           [NUM_TRIP-1:0] trip_async_i,
    input  logic           [NUM_TRIP-1:0] ost_en_i,
    input  logic           [NUM_TRIP-1:0] cbc_en_i,
    input  pwm_pkg::filt_t                filt_i,
    input  logic                          frc_ost_i,
    input  logic                          frc_cbc_i,
    input  logic                          clr_ost_i,
    input  logic                          zero_i,
    output logic                          trip_o,
    output logic                          ost_o,
    output logic                          cbc_o,
    output logic                          cbc_set_o,
    output logic           [NUM_TRIP-1:0] sync_o,
    output logic           [NUM_TRIP-1:0] hit_o
);

  localparam pwm_pkg::filt_t RUN_MAX = '1;
  localparam pwm_pkg::filt_t RUN_ONE = pwm_pkg::filt_t'(1);

  logic [NUM_TRIP-1:0] trip_s;
  logic [NUM_TRIP-1:0] hit;
  pwm_pkg::filt_t [NUM_TRIP-1:0] run_q;
  pwm_pkg::filt_t [NUM_TRIP-1:0] run_d;
  logic ost_hit;
  logic cbc_hit;
  logic ost_q;
  logic cbc_q;
  logic ost_d;
  logic cbc_d;

  // Trip pins are asynchronous; they enter here and nowhere else on the
  // clocked side (the asynchronous gate at the top uses the raw pins). One
  // synchronizer per pin: the pins are independent, no bus crosses.
  for (genvar trip_idx = 0; trip_idx < NUM_TRIP; trip_idx++) begin : g_sync
    cmn_sync #(
        .WIDTH (1),
        .STAGES(pwm_pkg::SYNC_STAGES)
    ) u_sync_trip (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .async_i(trip_async_i[trip_idx]),
        .sync_o (trip_s[trip_idx])
    );
  end

  // Filter: a hit needs the synchronized pin high in this cycle and the
  // filt_i cycles before it; run counts the earlier ones, saturating.
  for (genvar trip_idx = 0; trip_idx < NUM_TRIP; trip_idx++) begin : g_filter
    assign run_d[trip_idx] = !trip_s[trip_idx] ? '0 :
                             (run_q[trip_idx] == RUN_MAX) ? RUN_MAX :
                             run_q[trip_idx] + RUN_ONE;
    assign hit[trip_idx] = trip_s[trip_idx] && (run_q[trip_idx] >= filt_i);
  end

  assign ost_hit = |(hit & ost_en_i);
  assign cbc_hit = |(hit & cbc_en_i);

  // Set wins over clear. A hit acts on the outputs in its own cycle (trip_o
  // is combinational from the filter) so the pins are off three clocks
  // after the pin is first sampled; the latches hold it from then on.
  assign ost_d   = ost_hit || frc_ost_i || (ost_q && !clr_ost_i);
  assign cbc_d   = cbc_hit || frc_cbc_i || (cbc_q && !zero_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      ost_q <= 1'b0;
      cbc_q <= 1'b0;
    end else begin
      run_q <= run_d;
      ost_q <= ost_d;
      cbc_q <= cbc_d;
    end
  end

  assign trip_o    = ost_q || cbc_q || ost_hit || cbc_hit;
  assign ost_o     = ost_q;
  assign cbc_o     = cbc_q;
  assign cbc_set_o = cbc_hit || frc_cbc_i;
  assign sync_o    = trip_s;
  assign hit_o     = hit;

`ifndef SYNTHESIS
  initial begin
    a_num_trip_range :
    assert (NUM_TRIP >= 1 && NUM_TRIP <= pwm_pkg::MAX_TRIP)
    else $fatal(1, "pwm_trip: NUM_TRIP must be 1 to %0d", pwm_pkg::MAX_TRIP);
  end

  // verilog_format: off
  // The one-shot latch falls only on a clear without a one-shot hit.
  a_ost_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ost_q && !clr_ost_i |=> ost_q)
  else $error("pwm_trip: one-shot trip released without a clear");

  // The cycle-by-cycle latch falls only at a zero event.
  a_cbc_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cbc_q && !zero_i |=> cbc_q)
  else $error("pwm_trip: cycle-by-cycle trip released outside a period start");

  // An enabled hit is latched: the outputs stay tripped after the pin falls.
  a_ost_hit_latches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|(hit & ost_en_i)) |=> ost_q)
  else $error("pwm_trip: one-shot hit not latched");

  a_cbc_hit_latches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|(hit & cbc_en_i)) |=> cbc_q)
  else $error("pwm_trip: cycle-by-cycle hit not latched");

  // With a filter, a hit needs the synchronized pin high in the cycle before
  // too: a one-cycle pulse never trips.
  for (genvar trip_idx = 0; trip_idx < NUM_TRIP; trip_idx++) begin : g_filter_check
    a_filter_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit[trip_idx] && filt_i != '0 && $stable(filt_i) |-> $past(trip_s[trip_idx]))
    else $error("pwm_trip: filtered hit without the pin high in the cycle before");
  end
  // verilog_format: on
`endif

endmodule
