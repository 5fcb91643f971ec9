// Unit bench of snslink_check: random frames (N 8 to 64) with crc_next_i
// from the bench's own CRC, random CRC position (also partly outside the
// frame), skip, field order, masks, polarities, clean, corrupted and stuck
// frames, timeouts, thresholds 1 to 255, link clears (also in the verdict
// cycle), resets; every output compared with the check model every cycle.
module tb_snslink_check;

  import snslink_tb_crc_pkg::*;
  import snslink_tb_model_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

  logic clk;
  logic rst_n;
  logic start;
  logic bit_valid;
  logic bit_value;
  snslink_pkg::len_t idx;
  logic last;
  logic timeout;
  snslink_pkg::len_t rx_len;
  logic crc_en;
  snslink_pkg::crc_width_t crc_width;
  logic field_lsb;
  snslink_pkg::pos_t crc_pos;
  snslink_pkg::pos_t crc_skip;
  snslink_pkg::crc_t crc_next;
  logic stuck_en;
  logic err_pol;
  logic warn_pol;
  snslink_pkg::data_t err_mask;
  snslink_pkg::data_t warn_mask;
  snslink_pkg::err_cnt_t err_thr;
  logic link_clr;
  logic crc_bit;
  logic verdict;
  snslink_pkg::frame_res_t frame_res;
  snslink_pkg::err_cnt_t err_cnt;
  logic link_fault;

  snslink_check dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .bit_valid_i (bit_valid),
      .bit_i       (bit_value),
      .idx_i       (idx),
      .last_i      (last),
      .timeout_i   (timeout),
      .rx_len_i    (rx_len),
      .crc_en_i    (crc_en),
      .crc_width_i (crc_width),
      .field_lsb_i (field_lsb),
      .crc_pos_i   (crc_pos),
      .crc_skip_i  (crc_skip),
      .crc_next_i  (crc_next),
      .stuck_en_i  (stuck_en),
      .err_pol_i   (err_pol),
      .warn_pol_i  (warn_pol),
      .err_mask_i  (err_mask),
      .warn_mask_i (warn_mask),
      .err_thr_i   (err_thr),
      .link_clr_i  (link_clr),
      .crc_bit_o   (crc_bit),
      .verdict_o   (verdict),
      .frame_o     (frame_res),
      .err_cnt_o   (err_cnt),
      .link_fault_o(link_fault)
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

  cmn_tb_pkg::cmn_tb_report report = new("tb_snslink_check");
  check_model model = new();
  check_in_t cin;
  crc_params_t params;
  crc_word_t crc_reg;

  longint unsigned cycles;
  longint unsigned compared;
  longint unsigned verdicts;
  longint unsigned flag_seen[7];
  longint unsigned link_rises;
  longint unsigned clears_in_verdict;
  longint unsigned resets;
  longint unsigned partial_fields;
  int unsigned link_clr_rate;

  // One cycle: the check's inputs, crc_next_i from the bench's register
  // (stepped when the model says the bit is covered), the compare in the
  // middle of the cycle, the edge.
  task automatic cycle(input bit start_now, input bit valid_now, input bit value,
                       input int unsigned index, input bit last_now, input bit timeout_now,
                       input bit clear_now);
    bit covered_now;
    crc_word_t next_reg;
    bit bad;
    start = start_now;
    bit_valid = valid_now;
    bit_value = value;
    idx = snslink_pkg::len_t'(index);
    last = last_now;
    timeout = timeout_now;
    link_clr = clear_now;
    cin.start = start_now;
    cin.bit_valid = valid_now;
    cin.bit_value = value;
    cin.bit_idx = index;
    cin.last = last_now;
    cin.timeout = timeout_now;
    cin.rx_len = int'(rx_len);
    cin.crc_en = crc_en;
    cin.crc_pos = int'(crc_pos);
    cin.crc_skip = int'(crc_skip);
    cin.field_lsb = field_lsb;
    cin.stuck_en = stuck_en;
    cin.err_pol = err_pol;
    cin.warn_pol = warn_pol;
    cin.err_mask = err_mask;
    cin.warn_mask = warn_mask;
    cin.err_thr = int'(err_thr);
    cin.link_clr = clear_now;
    covered_now = valid_now &&
        check_model::covered(index, int'(rx_len), int'(crc_pos), int'(crc_skip), params.width);
    next_reg = covered_now ? step(params, crc_reg, value) : crc_reg;
    crc_next = finish(params, next_reg);
    #4;
    model.eval(cin, params, crc_next);
    if (rst_n) begin
      bad = crc_bit !== model.crc_bit || verdict !== model.verdict ||
          err_cnt !== snslink_pkg::err_cnt_t'(model.err_cnt) || link_fault !== model.link;
      if (model.verdict) begin
        bad |= frame_res.data !== model.frame_data || frame_res.crc !== model.frame_crc ||
            frame_res.flags !== snslink_pkg::res_flags_t'(model.flags);
        verdicts++;
        for (int fdx = 0; fdx < 7; fdx++) if (model.flags[fdx]) flag_seen[fdx]++;
        if (clear_now) clears_in_verdict++;
      end
      report.checks += 5;
      compared++;
      if (bad) begin
        report.error($sformatf(
                     "cycle %0d: crc_bit %b verdict %b err_cnt %0d link %b frame %h/%h/%b; model %b %b %0d %b %h/%h/%b (N %0d W %0d pos %0d skip %0d idx %0d)",
                     cycles,
                     crc_bit,
                     verdict,
                     err_cnt,
                     link_fault,
                     frame_res.data,
                     frame_res.crc,
                     frame_res.flags,
                     model.crc_bit,
                     model.verdict,
                     model.err_cnt,
                     model.link,
                     model.frame_data,
                     model.frame_crc,
                     model.flags,
                     rx_len,
                     params.width,
                     crc_pos,
                     crc_skip,
                     index
                     ));
      end
    end
    @(posedge clk);
    #1;
    cycles++;
    if (rst_n) begin
      if (!model.link && link_fault === 1'b1) link_rises++;
      model.step(cin);
      crc_reg = start_now ? (params.init & width_mask(params.width)) : next_reg;
    end
  endtask

  function automatic bit clear_roll();
    return $urandom_range(0, 999) < link_clr_rate;
  endfunction

  task automatic idle_cycles(int unsigned count);
    repeat (count) cycle(1'b0, 1'b0, 1'b0, 0, 1'b0, 1'b0, clear_roll());
  endtask

  task automatic new_settings();
    int width;
    rx_len = snslink_pkg::len_t'($urandom_range(8, 64));
    if ($urandom_range(0, 4) == 0)
      rx_len = snslink_pkg::len_t'(($urandom_range(0, 1) != 0) ? 8 : 64);
    width = $urandom_range(3, 16);
    params.name = "random";
    params.width = width;
    params.poly = crc_word_t'($urandom()) | 16'h1;
    params.init = crc_word_t'($urandom());
    params.xorout = crc_word_t'($urandom());
    params.refin = 1'b0;
    params.refout = 1'($urandom_range(0, 1));
    params.check = '0;
    crc_width = snslink_pkg::crc_width_t'(width);
    case ($urandom_range(
        0, 4
    ))
      0: crc_pos = snslink_pkg::pos_t'((int'(rx_len) >= width) ? int'(rx_len) - width : 0);
      1: crc_pos = '0;
      // Partly or wholly outside the frame.
      2:
      crc_pos = snslink_pkg::pos_t
          '($urandom_range(int'(rx_len) > width ? int'(rx_len) - width + 1 : 0, 63));
      default: crc_pos = snslink_pkg::pos_t'($urandom_range(0, 63));
    endcase
    if (int'(crc_pos) + width > int'(rx_len)) partial_fields++;
    crc_skip = snslink_pkg::pos_t
        '(($urandom_range(0, 2) == 0) ? $urandom_range(0, 63) : $urandom_range(0, 2));
    field_lsb = 1'($urandom_range(0, 1));
    crc_en = ($urandom_range(0, 5) != 0);
    stuck_en = ($urandom_range(0, 3) != 0);
    err_pol = 1'($urandom_range(0, 1));
    warn_pol = 1'($urandom_range(0, 1));
    err_mask = '0;
    warn_mask = '0;
    repeat ($urandom_range(0, 3)) err_mask[$urandom_range(0, 63)] = 1'b1;
    repeat ($urandom_range(0, 3)) warn_mask[$urandom_range(0, 63)] = 1'b1;
    case ($urandom_range(
        0, 4
    ))
      0: err_thr = 8'd1;
      1: err_thr = 8'd255;
      default: err_thr = 8'($urandom_range(1, 6));
    endcase
    link_clr_rate = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 20);
  endtask

  // A frame word of the given kind, with its CRC in the field when clean.
  function automatic logic [63:0] make_word(int unsigned kind);
    logic [63:0] word;
    logic [63:0] in_frame;
    bit message[$];
    crc_word_t value;
    crc_word_t field;
    int unsigned n;
    n = int'(rx_len);
    in_frame = (n >= 64) ? '1 : ((64'd1 << n) - 64'd1);
    word = {$urandom(), $urandom()} & in_frame;
    if (kind == 1) return in_frame;  // stuck high
    if (kind == 2) return '0;  // stuck low
    for (int unsigned bit_idx = 0; bit_idx < n; bit_idx++) begin
      int unsigned pos;
      pos = n - 1 - bit_idx;
      if (check_model::covered(bit_idx, n, int'(crc_pos), int'(crc_skip), params.width)) begin
        message.push_back(word[pos]);
      end
    end
    value = crc_of_bits(params, message);
    field = field_lsb ? reflect(value, params.width) : value;
    for (int fdx = 0; fdx < params.width; fdx++) begin
      if (int'(crc_pos) + fdx < int'(n)) word[int'(crc_pos)+fdx] = field[fdx];
    end
    // kind 3: one flipped bit anywhere in the frame.
    if (kind == 3) begin
      int unsigned pos;
      pos = $urandom_range(0, n - 1);
      word[pos] = !word[pos];
    end
    return word;
  endfunction

  task automatic frame();
    int unsigned kind;
    logic [63:0] word;
    int unsigned n;
    if ($urandom_range(0, 3) == 0) new_settings();
    n = int'(rx_len);
    kind = $urandom_range(0, 9);
    if (kind > 4) kind = 0;
    word = make_word(kind);
    cycle(1'b1, 1'b0, 1'b0, 0, 1'b0, 1'b0, clear_roll());
    idle_cycles($urandom_range(1, 3));
    if (kind == 4) begin
      // Timeout: samples but no data bit, then the last sample.
      idle_cycles($urandom_range(0, 20));
      cycle(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b1, clear_roll());
    end else begin
      for (int unsigned bit_idx = 0; bit_idx < n; bit_idx++) begin
        if ($urandom_range(0, 3) == 0) idle_cycles($urandom_range(1, 4));
        cycle(1'b0, 1'b1, word[n-1-bit_idx], bit_idx, bit_idx == n - 1, 1'b0, clear_roll());
      end
    end
    if ($urandom_range(0, 1) != 0) idle_cycles($urandom_range(1, 3));
    if ($urandom_range(0, 299) == 0) begin
      #2;
      rst_n = 1'b0;
      model.reset();
      resets++;
      idle_cycles($urandom_range(1, 3));
      #1;
      rst_n = 1'b1;
    end
  endtask

  initial begin
    int unsigned num_frames;
    int unsigned seed;
    if (!$value$plusargs("frames=%d", num_frames)) num_frames = 4000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycles = 0;
    compared = 0;
    verdicts = 0;
    link_rises = 0;
    clears_in_verdict = 0;
    resets = 0;
    partial_fields = 0;
    foreach (flag_seen[fdx]) flag_seen[fdx] = 0;
    crc_reg = '0;
    rst_n = 1'b0;
    start = 1'b0;
    bit_valid = 1'b0;
    bit_value = 1'b0;
    idx = '0;
    last = 1'b0;
    timeout = 1'b0;
    link_clr = 1'b0;
    crc_next = '0;
    new_settings();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned fdx = 0; fdx < num_frames; fdx++) frame();
    $display(
        "SUMMARY tb_snslink_check: %0d cycles compared, %0d verdicts (flags seen ok %0d crc_err %0d timeout %0d stuck_hi %0d stuck_lo %0d sens_err %0d sens_warn %0d), %0d link faults raised, %0d clears in a verdict cycle, %0d fields partly outside, %0d resets",
        compared, verdicts, flag_seen[0], flag_seen[1], flag_seen[2], flag_seen[3], flag_seen[4],
        flag_seen[5], flag_seen[6], link_rises, clears_in_verdict, partial_fields, resets);
    report.finish("",
                  flag_seen[0] > 0 && flag_seen[1] > 0 && flag_seen[2] > 0 &&
                  flag_seen[3] > 0 && flag_seen[4] > 0 && flag_seen[5] > 0 && flag_seen[6] > 0 &&
                  link_rises > 0 && clears_in_verdict > 0 && partial_fields > 0);
  end

endmodule
