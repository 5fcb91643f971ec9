// Unit bench of snslink_crc: the bench's own CRC (two forms) against the
// catalogue's check values, the unit on every catalogue set over
// "123456789", then random parameter sets and messages of 0 to 80 bits with
// gaps, loads with and without a bit, back-to-back messages and resets;
// crc_next_o is compared with the bench's loop in every cycle.
module tb_snslink_crc;

  import snslink_tb_crc_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic rst_n;
  logic load;
  logic bit_valid;
  logic bit_value;
  snslink_pkg::crc_par_t par;
  snslink_pkg::crc_t crc_next;

  snslink_crc dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .load_i     (load),
      .bit_valid_i(bit_valid),
      .bit_i      (bit_value),
      .par_i      (par),
      .crc_next_o (crc_next)
  );

  cmn_tb_watchdog #(.LIMIT(WATCHDOG_CYCLES)) u_watchdog (.clk_i(clk));

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    $assertoff(0, dut);
    @(posedge clk);
    #1;
    if (!$test$plusargs("dut_assertions_off")) $asserton(0, dut);
  end

  cmn_tb_pkg::cmn_tb_report report = new("tb_snslink_crc");

  // The bench's register and parameter set.
  crc_params_t params;
  crc_word_t model_reg;
  bit model_valid;  // a load has happened since the last reset
  longint unsigned cycles;
  longint unsigned compared;
  longint unsigned messages;
  longint unsigned catalogue_checked;
  longint unsigned resets;
  int unsigned longest;

  function automatic snslink_pkg::crc_par_t to_par(crc_params_t value);
    snslink_pkg::crc_par_t result;
    result.width  = snslink_pkg::crc_width_t'(value.width);
    result.poly   = value.poly;
    result.init   = value.init;
    result.xorout = value.xorout;
    result.refout = value.refout;
    return result;
  endfunction

  // One cycle: drive, compare crc_next_o in the middle of the cycle with
  // the loop's reg' of this cycle, take the edge.
  task automatic cycle(input bit do_load, input bit do_bit, input bit value);
    crc_word_t next_reg;
    crc_word_t want;
    load = do_load;
    bit_valid = do_bit;
    bit_value = value;
    par = to_par(params);
    #4;
    next_reg = model_reg;
    if (do_load) next_reg = params.init & width_mask(params.width);
    if (do_bit) next_reg = step(params, next_reg, value);
    want = finish(params, next_reg);
    if (model_valid || do_load) begin
      compared++;
      report.check_equal($sformatf(
                         "cycle %0d crc_next_o (width %0d load %0d bit %0d/%0d)",
                         cycles,
                         params.width,
                         do_load,
                         do_bit,
                         value
                         ), 64'(crc_next), 64'(want));
    end
    @(posedge clk);
    #1;
    cycles++;
    model_reg = next_reg;
    if (do_load) model_valid = 1'b1;
  endtask

  // A message: a load (alone, or with the first bit), then the bits with
  // random gaps; returns the final CRC shown after the last bit, early in
  // the next cycle with neither bit nor load (the caller's next cycle
  // continues from there).
  task automatic message(input bit bits[$], input bit load_with_bit, input int unsigned gap_rate,
                         output crc_word_t result);
    int unsigned first;
    first = 0;
    if (load_with_bit && bits.size() > 0) begin
      cycle(1'b1, 1'b1, bits[0]);
      first = 1;
    end else begin
      cycle(1'b1, 1'b0, 1'b0);
    end
    for (int unsigned idx = first; idx < bits.size(); idx++) begin
      while ($urandom_range(0, 99) < gap_rate) cycle(1'b0, 1'b0, 1'b0);
      cycle(1'b0, 1'b1, bits[idx]);
    end
    if (bits.size() > longest) longest = bits.size();
    messages++;
    // The result shows in a cycle with neither bit nor load.
    load = 1'b0;
    bit_valid = 1'b0;
    #3;
    result = crc_next;
  endtask

  task automatic do_reset();
    #1;
    rst_n = 1'b0;
    model_valid = 1'b0;
    resets++;
    repeat ($urandom_range(1, 3)) cycle(1'b0, 1'b0, 1'b0);
    #1;
    rst_n = 1'b1;
  endtask

  function automatic crc_params_t random_params();
    crc_params_t value;
    value.name   = "random";
    value.width  = $urandom_range(3, 16);
    value.poly   = crc_word_t'($urandom());
    value.init   = crc_word_t'($urandom());
    value.xorout = crc_word_t'($urandom());
    // Bits at W and above must be ignored: they are left random.
    value.refin  = 1'b0;
    value.refout = 1'($urandom_range(0, 1));
    value.check  = '0;
    case ($urandom_range(
        0, 5
    ))
      0: value.init = '0;
      1: value.init = '1;
      2: value.xorout = '0;
      default: ;
    endcase
    return value;
  endfunction

  initial begin
    crc_params_t entries[$];
    byte unsigned ascii[$];
    bit message_bits[$];
    crc_word_t result;
    int unsigned num_messages;
    int unsigned seed;
    if (!$value$plusargs("messages=%d", num_messages)) num_messages = 3000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles = 0;
    compared = 0;
    messages = 0;
    catalogue_checked = 0;
    resets = 0;
    longest = 0;
    model_reg = '0;
    model_valid = 1'b0;
    rst_n = 1'b0;
    load = 1'b0;
    bit_valid = 1'b0;
    bit_value = 1'b0;
    catalogue(entries);
    params = entries[0];
    par = to_par(params);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) cycle(1'b0, 1'b0, 1'b0);

    // The bench's own CRC: both forms against the published check values.
    check_message(ascii);
    foreach (entries[idx]) begin
      bytes_to_bits(entries[idx], ascii, message_bits);
      report.check_equal({"loop form, ", entries[idx].name}, 64'(crc_of_bits(
                         entries[idx], message_bits)), 64'(entries[idx].check));
      report.check_equal({"division form, ", entries[idx].name}, 64'(crc_by_division(
                         entries[idx], message_bits)), 64'(entries[idx].check));
    end

    // The unit on every catalogue set: the bytes on the line MSB first, or
    // LSB first when refin is set; the result after the last bit.
    for (int pass = 0; pass < 3; pass++) begin
      foreach (entries[idx]) begin
        params = entries[idx];
        bytes_to_bits(entries[idx], ascii, message_bits);
        message(message_bits, pass == 1, (pass == 2) ? 30 : 0, result);
        catalogue_checked++;
        report.check_equal($sformatf(
                           "%s check value on the unit (pass %0d)", entries[idx].name, pass),
                           64'(result), 64'(entries[idx].check));
        cycle(1'b0, 1'b0, 1'b0);
      end
    end

    // Random sets and messages, back to back or apart, resets now and then.
    for (int unsigned idx = 0; idx < num_messages; idx++) begin
      int unsigned length;
      params = random_params();
      if ($urandom_range(0, 3) == 0) params = entries[$urandom_range(0, entries.size()-1)];
      length = $urandom_range(0, 80);
      if ($urandom_range(0, 9) == 0) length = $urandom_range(0, 2);
      message_bits.delete();
      repeat (length) message_bits.push_back(1'($urandom_range(0, 1)));
      message(message_bits, 1'($urandom_range(0, 1)), $urandom_range(0, 2) * 20, result);
      report.check_equal($sformatf("message %0d of %0d bits, width %0d", idx, length, params.width),
                         64'(result), 64'(crc_of_bits(params, message_bits)));
      if ($urandom_range(0, 1) != 0) cycle(1'b0, 1'b0, 1'b0);
      if ($urandom_range(0, 199) == 0) do_reset();
    end
    $display(
        "SUMMARY tb_snslink_crc: %0d cycles compared, %0d messages (longest %0d bits), %0d catalogue checks on the unit, %0d resets",
        compared, messages, longest, catalogue_checked, resets);
    report.finish("", catalogue_checked == 3 * entries.size() && longest >= 80 && resets > 0);
  end

endmodule
