// Proof harness of snslink_crc: free width (WIDTH_LO to WIDTH_HI),
// polynomial, initial value, final XOR, reflection, message length (0 to
// 64) and 64 message bits. The unit gets a load, then the message one bit
// a cycle; after the last bit its output must equal this harness's CRC
// function of the whole message, evaluated by its own loop.
module snslink_crc_formal #(
    parameter int unsigned WIDTH_LO = 3,
    parameter int unsigned WIDTH_HI = 16,
    parameter bit FIRST_WITH_LOAD = 1'b0
) (
    input logic clk_i
);

  localparam int unsigned MSG_W = snslink_pkg::DATA_W;
  localparam int unsigned CRC_W = snslink_pkg::CRC_MAX_W;
  localparam int unsigned CNT_W = $clog2(MSG_W + 3);
  localparam int unsigned IDX_W = $clog2(CRC_W);
  // Bit i enters in cycle i (i + 1 after a lone load); the check comes
  // after the latest possible last bit.
  localparam int unsigned FIRST_BIT_CYCLE = FIRST_WITH_LOAD ? 0 : 1;
  localparam int unsigned CHECK_CYCLE = MSG_W + 1;

  // Free choices, constant over the whole trace: registers with a free
  // initial value that only ever hold it.
  logic [MSG_W-1:0] message;
  logic [CNT_W-1:0] length;
  snslink_pkg::crc_width_t width;
  snslink_pkg::crc_t poly;
  snslink_pkg::crc_t init;
  snslink_pkg::crc_t xorout;
  logic refout;
  always_ff @(posedge clk_i) begin
    message <= message;
    length  <= length;
    width   <= width;
    poly    <= poly;
    init    <= init;
    xorout  <= xorout;
    refout  <= refout;
  end

  always_comb begin
    m_length_range : assume (length <= CNT_W'(MSG_W));
    m_width_range :
    assume (width >= snslink_pkg::crc_width_t'(WIDTH_LO) &&
            width <= snslink_pkg::crc_width_t'(WIDTH_HI));
  end

  // The reference: the specification's loop over the whole message
  // (Architecture, CRC, Definition), then the reflection by index and the
  // final XOR.
  function automatic snslink_pkg::crc_t reference_crc(
      logic [MSG_W-1:0] bits, logic [CNT_W-1:0] bit_count, snslink_pkg::crc_width_t crc_width,
      snslink_pkg::crc_t crc_poly, snslink_pkg::crc_t crc_init, snslink_pkg::crc_t crc_xorout,
      logic crc_refout);
    snslink_pkg::crc_t keep;
    snslink_pkg::crc_t remainder;
    snslink_pkg::crc_t result;
    logic [IDX_W-1:0] top;
    logic fb;
    keep = snslink_pkg::crc_t'((17'(1) << crc_width) - 17'(1));
    top = IDX_W'(crc_width - snslink_pkg::crc_width_t'(1));
    remainder = crc_init & keep;
    for (int unsigned idx = 0; idx < MSG_W; idx++) begin
      fb = remainder[top] ^ bits[idx];
      if (idx < 32'(bit_count)) begin
        remainder = ((remainder << 1) & keep) ^ (fb ? (crc_poly & keep) : '0);
      end
    end
    result = remainder;
    if (crc_refout) begin
      for (int unsigned idx = 0; idx < CRC_W; idx++) begin
        if (idx < 32'(crc_width)) begin
          result[idx] = remainder[IDX_W'(32'(crc_width)-1-idx)];
        end
      end
    end
    return (result ^ crc_xorout) & keep;
  endfunction

  // Feeding by cycle number: the first cycle loads (alone, or with bit 0),
  // then bit i in cycle FIRST_BIT_CYCLE + i while i < length.
  logic [CNT_W-1:0] cycle_q = '0;
  logic [CNT_W-1:0] bit_idx;
  logic load;
  logic bit_valid;
  logic bit_value;
  snslink_pkg::crc_t crc_next;

  always_ff @(posedge clk_i) begin
    if (cycle_q != CNT_W'(CHECK_CYCLE)) begin
      cycle_q <= cycle_q + CNT_W'(1);
    end
  end

  assign load = (cycle_q == '0);
  assign bit_idx = cycle_q - CNT_W'(FIRST_BIT_CYCLE);
  assign bit_valid = (cycle_q >= CNT_W'(FIRST_BIT_CYCLE)) && (bit_idx < length);
  assign bit_value = message[bit_idx[IDX_W+1:0]];

  snslink_crc u_dut (
      .clk_i      (clk_i),
      .rst_ni     (1'b1),
      .load_i     (load),
      .bit_valid_i(bit_valid),
      .bit_i      (bit_value),
      .par_i      ('{width: width, poly: poly, init: init, xorout: xorout, refout: refout}),
      .crc_next_o (crc_next)
  );

  // In the check cycle no bit comes any more, so crc_next_o is the CRC of
  // the whole message.
  always_comb begin
    if (cycle_q == CNT_W'(CHECK_CYCLE)) begin
      a_equals_reference :
      assert (crc_next == reference_crc(message, length, width, poly, init, xorout, refout));
    end
  end

  // Non-vacuity: the check cycle is reached with the extreme lengths, both
  // reflections and the extreme widths.
  always_comb begin
    if (cycle_q == CNT_W'(CHECK_CYCLE)) begin
      c_empty_message : cover (length == '0);
      c_full_message_reflected : cover (length == CNT_W'(MSG_W) && refout);
      c_full_message_plain : cover (length == CNT_W'(MSG_W) && !refout);
      c_width_lo : cover (width == snslink_pkg::crc_width_t'(WIDTH_LO));
      c_width_hi : cover (width == snslink_pkg::crc_width_t'(WIDTH_HI));
      c_odd_length : cover (length == CNT_W'(37) && crc_next != '0);
    end
  end

endmodule
