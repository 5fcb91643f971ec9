// Result buffer: the latest frame result with its frame number and valid
// strobe (written in one edge, so logic beside the block never sees it
// torn), and the data and CRC snapshot a RES_STAT read takes for the bus.
module snslink_result (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    verdict_i,
    input  snslink_pkg::frame_res_t frame_i,
    input  logic                    snap_i,
    output logic                    res_valid_o,
    output snslink_pkg::result_t    res_o,
    output snslink_pkg::data_t      snap_data_o,
    output snslink_pkg::crc_t       snap_crc_o,
    output snslink_pkg::fcnt_t      snap_count_o,
    output logic                    new_o
);

  snslink_pkg::result_t latest_q;
  snslink_pkg::data_t snap_data_q;
  snslink_pkg::crc_t snap_crc_q;
  snslink_pkg::fcnt_t snap_count_q;
  logic valid_q;
  logic new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
      snap_data_q <= '0;
      snap_crc_q  <= '0;
      snap_count_q <= '0;
      valid_q  <= 1'b0;
      new_q    <= 1'b0;
    end else begin
      valid_q <= verdict_i;
      if (verdict_i) begin
        latest_q <= '{
            count: latest_q.count + snslink_pkg::fcnt_t'(1),
            data: frame_i.data,
            crc: frame_i.crc,
            flags: frame_i.flags
        };
      end
      // The snapshot takes the result of the read's own cycle; the read
      // itself returns that result's number and flags, RES_CRC the number
      // again so a reader can tell that its words belong together.
      if (snap_i) begin
        snap_data_q  <= latest_q.data;
        snap_crc_q   <= latest_q.crc;
        snap_count_q <= latest_q.count;
      end
      new_q <= verdict_i || (new_q && !snap_i);
    end
  end

  assign res_valid_o = valid_q;
  assign res_o = latest_q;
  assign snap_data_o = snap_data_q;
  assign snap_crc_o = snap_crc_q;
  assign snap_count_o = snap_count_q;
  assign new_o = new_q;

`ifndef SYNTHESIS
  // verilog_format: off
  // The latest result changes only with a verdict, and its number moves by one.
  a_result_only_at_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !verdict_i |=> $stable(latest_q) && !res_valid_o)
  else $error("snslink_result: latest result changed without a verdict");

  a_count_steps_by_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    verdict_i |=> latest_q.count == $past(latest_q.count) + snslink_pkg::fcnt_t'(1))
  else $error("snslink_result: frame number did not step by one");

  // The snapshot changes only by a read.
  a_snapshot_only_by_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !snap_i |=> $stable(snap_data_q) && $stable(snap_crc_q) && $stable(snap_count_q))
  else $error("snslink_result: snapshot changed without a read");
  // verilog_format: on
`endif

endmodule
