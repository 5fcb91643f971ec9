// Behavioural CRC of the snslink benches, written from the textbook
// definition (no RTL shared): a shift-register form and a polynomial
// division form, and the check values of common CRCs from the catalogue.
package snslink_tb_crc_pkg;

  localparam int unsigned MAX_WIDTH = 16;

  typedef logic [MAX_WIDTH-1:0] crc_word_t;

  // Parameters in the catalogue's own terms: poly without its x^width term,
  // init and xorout as register values, refin (each byte taken LSB first)
  // and refout (the register reflected before xorout).
  typedef struct {
    string     name;
    int        width;
    crc_word_t poly;
    crc_word_t init;
    crc_word_t xorout;
    bit        refin;
    bit        refout;
    crc_word_t check;
  } crc_params_t;

  function automatic crc_word_t width_mask(int width);
    return crc_word_t'((32'd1 << width) - 32'd1);
  endfunction

  // The lowest width bits of value in reverse order.
  function automatic crc_word_t reflect(crc_word_t value, int width);
    crc_word_t result;
    result = '0;
    for (int idx = 0; idx < width; idx++) result[idx] = value[width-1-idx];
    return result;
  endfunction

  // One message bit into the register (direct form, MSB of the register
  // leaves first): the feedback is the leaving bit XOR the message bit.
  function automatic crc_word_t step(crc_params_t params, crc_word_t state, bit message_bit);
    bit feedback;
    crc_word_t mask;
    mask = width_mask(params.width);
    feedback = state[params.width-1] ^ message_bit;
    state = (state << 1) & mask;
    if (feedback) state = state ^ (params.poly & mask);
    return state;
  endfunction

  // Final stage: reflection of the register, then the final XOR.
  function automatic crc_word_t finish(crc_params_t params, crc_word_t state);
    if (params.refout) state = reflect(state, params.width);
    return (state ^ params.xorout) & width_mask(params.width);
  endfunction

  // CRC of a bit stream in the order given (the order the bits travel).
  function automatic crc_word_t crc_of_bits(crc_params_t params, bit message[$]);
    crc_word_t state;
    state = params.init & width_mask(params.width);
    foreach (message[idx]) state = step(params, state, message[idx]);
    return finish(params, state);
  endfunction

  // The bit stream of bytes: MSB first, or LSB first when refin is set.
  function automatic void bytes_to_bits(crc_params_t params, byte unsigned data[$],
                                        ref bit message[$]);
    message.delete();
    foreach (data[idx]) begin
      for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
        message.push_back(params.refin ? data[idx][bit_idx] : data[idx][7-bit_idx]);
      end
    end
  endfunction

  function automatic crc_word_t crc_of_bytes(crc_params_t params, byte unsigned data[$]);
    bit message[$];
    bytes_to_bits(params, data, message);
    return crc_of_bits(params, message);
  endfunction

  // The same CRC as the remainder of a long division: the message times
  // x^width, with the initial value added over its first width bits,
  // divided by x^width + poly. Written apart from step() so that the two
  // forms check each other.
  function automatic crc_word_t crc_by_division(crc_params_t params, bit message[$]);
    bit dividend[$];
    bit divisor[$];
    int length;
    crc_word_t remainder;
    length = message.size();
    foreach (message[idx]) dividend.push_back(message[idx]);
    for (int idx = 0; idx < params.width; idx++) dividend.push_back(1'b0);
    for (int idx = 0; idx < params.width; idx++) begin
      dividend[idx] = dividend[idx] ^ params.init[params.width-1-idx];
    end
    divisor.push_back(1'b1);
    for (int idx = params.width - 1; idx >= 0; idx--) divisor.push_back(params.poly[idx]);
    for (int idx = 0; idx < length; idx++) begin
      if (dividend[idx]) begin
        for (int jdx = 0; jdx <= params.width; jdx++) begin
          dividend[idx+jdx] = dividend[idx+jdx] ^ divisor[jdx];
        end
      end
    end
    remainder = '0;
    for (int idx = 0; idx < params.width; idx++)
    remainder[params.width-1-idx] = dividend[length+idx];
    return finish(params, remainder);
  endfunction

  // "123456789" in ASCII: the message of every catalogue check value.
  function automatic void check_message(ref byte unsigned data[$]);
    data.delete();
    for (int idx = 1; idx <= 9; idx++) data.push_back(byte'(32'h30 + idx));
  endfunction

  // Check values typed in from the CRC RevEng catalogue ("Catalogue of
  // parametrised CRC algorithms", Greg Cook): width, poly, init, xorout,
  // refin, refout and the CRC of "123456789". BiSS-C uses the polynomial
  // of CRC-6/G-704 (x^6 + x + 1) sent MSB first and inverted; the
  // catalogue has no entry for that variant, so it is checked against the
  // two forms above only.
  function automatic void catalogue(ref crc_params_t entries[$]);
    entries.delete();
    entries.push_back('{"CRC-3/GSM", 3, 16'h3, 16'h0, 16'h7, 1'b0, 1'b0, 16'h4});
    entries.push_back('{"CRC-3/ROHC", 3, 16'h3, 16'h7, 16'h0, 1'b1, 1'b1, 16'h6});
    entries.push_back('{"CRC-4/G-704", 4, 16'h3, 16'h0, 16'h0, 1'b1, 1'b1, 16'h7});
    entries.push_back('{"CRC-4/INTERLAKEN", 4, 16'h3, 16'hf, 16'hf, 1'b0, 1'b0, 16'hb});
    entries.push_back('{"CRC-5/EPC-C1G2", 5, 16'h09, 16'h09, 16'h00, 1'b0, 1'b0, 16'h00});
    entries.push_back('{"CRC-5/G-704", 5, 16'h15, 16'h00, 16'h00, 1'b1, 1'b1, 16'h07});
    entries.push_back('{"CRC-5/USB", 5, 16'h05, 16'h1f, 16'h1f, 1'b1, 1'b1, 16'h19});
    entries.push_back('{"CRC-6/G-704", 6, 16'h03, 16'h00, 16'h00, 1'b1, 1'b1, 16'h06});
    entries.push_back('{"CRC-6/CDMA2000-A", 6, 16'h27, 16'h3f, 16'h00, 1'b0, 1'b0, 16'h0d});
    entries.push_back('{"CRC-6/DARC", 6, 16'h19, 16'h00, 16'h00, 1'b1, 1'b1, 16'h26});
    entries.push_back('{"CRC-6/GSM", 6, 16'h2f, 16'h00, 16'h3f, 1'b0, 1'b0, 16'h13});
    entries.push_back('{"CRC-7/MMC", 7, 16'h09, 16'h00, 16'h00, 1'b0, 1'b0, 16'h75});
    entries.push_back('{"CRC-7/ROHC", 7, 16'h4f, 16'h7f, 16'h00, 1'b1, 1'b1, 16'h53});
    entries.push_back('{"CRC-8/SMBUS", 8, 16'h07, 16'h00, 16'h00, 1'b0, 1'b0, 16'hf4});
    entries.push_back('{"CRC-8/MAXIM-DOW", 8, 16'h31, 16'h00, 16'h00, 1'b1, 1'b1, 16'ha1});
    entries.push_back('{"CRC-8/AUTOSAR", 8, 16'h2f, 16'hff, 16'hff, 1'b0, 1'b0, 16'hdf});
    entries.push_back('{"CRC-8/SAE-J1850", 8, 16'h1d, 16'hff, 16'hff, 1'b0, 1'b0, 16'h4b});
    entries.push_back('{"CRC-8/I-432-1", 8, 16'h07, 16'h00, 16'h55, 1'b0, 1'b0, 16'ha1});
    entries.push_back('{"CRC-10/ATM", 10, 16'h233, 16'h000, 16'h000, 1'b0, 1'b0, 16'h199});
    entries.push_back('{"CRC-11/FLEXRAY", 11, 16'h385, 16'h01a, 16'h000, 1'b0, 1'b0, 16'h5a3});
    entries.push_back('{"CRC-12/UMTS", 12, 16'h80f, 16'h000, 16'h000, 1'b0, 1'b1, 16'hdaf});
    entries.push_back('{"CRC-13/BBC", 13, 16'h1cf5, 16'h0000, 16'h0000, 1'b0, 1'b0, 16'h04fa});
    entries.push_back('{"CRC-14/DARC", 14, 16'h0805, 16'h0000, 16'h0000, 1'b1, 1'b1, 16'h082d});
    entries.push_back('{"CRC-15/CAN", 15, 16'h4599, 16'h0000, 16'h0000, 1'b0, 1'b0, 16'h059e});
    entries.push_back('{"CRC-16/KERMIT", 16, 16'h1021, 16'h0000, 16'h0000, 1'b1, 1'b1, 16'h2189});
    entries.push_back('{"CRC-16/IBM-3740", 16, 16'h1021, 16'hffff, 16'h0000, 1'b0, 1'b0, 16'h29b1});
    entries.push_back('{"CRC-16/XMODEM", 16, 16'h1021, 16'h0000, 16'h0000, 1'b0, 1'b0, 16'h31c3});
    entries.push_back('{"CRC-16/IBM-SDLC", 16, 16'h1021, 16'hffff, 16'hffff, 1'b1, 1'b1, 16'h906e});
    entries.push_back('{"CRC-16/GENIBUS", 16, 16'h1021, 16'hffff, 16'hffff, 1'b0, 1'b0, 16'hd64e});
    entries.push_back('{"CRC-16/ARC", 16, 16'h8005, 16'h0000, 16'h0000, 1'b1, 1'b1, 16'hbb3d});
    entries.push_back('{"CRC-16/MODBUS", 16, 16'h8005, 16'hffff, 16'h0000, 1'b1, 1'b1, 16'h4b37});
  endfunction

endpackage
