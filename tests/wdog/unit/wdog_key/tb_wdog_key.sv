// Unit bench of wdog_key: every row of the key table (first key, repeated
// first key, second key in order and out of order, wrong values), the
// window edges (counter at W, W + 1, 1 and 0), W = 0 and W at or above the
// counter, clear_i in the cycle of a first key, keys while disabled, resets
// in operation; the three judgments and first_o checked every cycle.
module tb_wdog_key;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  // The service keys as the specification gives them (Registers, KEY).
  localparam wdog_pkg::key_t KEY1 = 16'hC35A;
  localparam wdog_pkg::key_t KEY2 = 16'h5AC3;

  logic clk;
  logic rst_n;
  logic en;
  logic key_valid;
  wdog_pkg::key_t key;
  wdog_pkg::cnt_t cnt;
  wdog_pkg::cnt_t window;
  logic clear;
  logic service;
  logic early;
  logic badkey;
  logic first;

  wdog_key dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .en_i       (en),
      .key_valid_i(key_valid),
      .key_i      (key),
      .cnt_i      (cnt),
      .window_i   (window),
      .clear_i    (clear),
      .service_o  (service),
      .early_o    (early),
      .badkey_o   (badkey),
      .first_o    (first)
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
    // +dut_assertions_off: the bench's own checks alone (used to measure
    // the bench against deliberate test bugs).
    if (!$test$plusargs("dut_assertions_off")) $asserton(0, dut);
  end

  // Model of the key sequence and the window judgment (Architecture,
  // Watchdog domain: events and next state; Interfaces, wdog_key).
  class key_model;
    bit first_q;
    bit service;
    bit early;
    bit badkey;

    function void reset();
      first_q = 1'b0;
    endfunction

    function void judge(bit en_in, bit valid_in, wdog_pkg::key_t key_in, wdog_pkg::cnt_t cnt_in,
                        wdog_pkg::cnt_t window_in);
      bit judged;
      bit k1;
      bit k2;
      judged = en_in && valid_in;
      k1 = key_in == KEY1;
      k2 = key_in == KEY2;
      service = judged && k2 && first_q && cnt_in != 0 && cnt_in <= window_in;
      early = judged && k2 && first_q && cnt_in > window_in;
      badkey = judged && !(k1 && !first_q) && !(k2 && first_q);
    endfunction

    function void step(bit en_in, bit valid_in, wdog_pkg::key_t key_in, bit clear_in);
      if (!en_in || clear_in) first_q = 1'b0;
      else if (valid_in) first_q = (key_in == KEY1) && !first_q;
    endfunction
  endclass

  cmn_tb_pkg::cmn_tb_report report;
  key_model model;

  longint unsigned cycles;
  longint unsigned resets;
  // Corners reached (each must be, see the end of the run).
  longint unsigned row_first, row_repeat, row_service, row_order, row_value;
  longint unsigned at_window, above_window, at_one, at_zero, window_zero, window_high;
  longint unsigned clear_with_first, keys_disabled, services, earlies, badkeys;

  function automatic wdog_pkg::key_t pick_key();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return KEY1;
      3, 4, 5: return KEY2;
      6: return KEY1 ^ (16'd1 << $urandom_range(0, 15));
      7: return KEY2 ^ (16'd1 << $urandom_range(0, 15));
      8: return 16'hC1EA;  // the cause-clear key
      default: return 16'($urandom());
    endcase
  endfunction

  function automatic wdog_pkg::cnt_t pick_window();
    case ($urandom_range(
        0, 5
    ))
      0: return 24'd0;
      1: return 24'hFF_FFFF;
      2: return 24'($urandom());
      default: return 24'($urandom_range(1, 60));
    endcase
  endfunction

  function automatic wdog_pkg::cnt_t pick_cnt(wdog_pkg::cnt_t window_in);
    case ($urandom_range(
        0, 7
    ))
      0: return window_in;
      1: return window_in + 24'd1;
      2: return window_in - 24'd1;
      3: return 24'd0;
      4: return 24'd1;
      5: return 24'hFF_FFFF;
      6: return 24'($urandom());
      default: return 24'($urandom_range(0, 80));
    endcase
  endfunction

  function void tally();
    bit judged;
    judged = en && key_valid;
    if (!en && key_valid) keys_disabled++;
    if (judged) begin
      if (key == KEY1 && !model.first_q) row_first++;
      else if (key == KEY1) row_repeat++;
      else if (key == KEY2 && model.first_q) row_service++;
      else if (key == KEY2) row_order++;
      else row_value++;
      if (key == KEY2 && model.first_q) begin
        if (cnt == window) at_window++;
        if (cnt == window + 24'd1 && window != 24'hFF_FFFF) above_window++;
        if (cnt == 24'd1) at_one++;
        if (cnt == 24'd0) at_zero++;
        if (window == 24'd0) window_zero++;
        if (window >= cnt) window_high++;
      end
      if (key == KEY1 && !model.first_q && clear) clear_with_first++;
    end
    if (model.service) services++;
    if (model.early) earlies++;
    if (model.badkey) badkeys++;
  endfunction

  function void compare(longint unsigned at_cycle);
    if (service !== model.service || early !== model.early || badkey !== model.badkey ||
        first !== model.first_q) begin
      string where;
      where = $sformatf(
          "cycle %0d (en %0b valid %0b key %04h cnt %06h W %06h first %0b clear %0b)",
          at_cycle,
          en,
          key_valid,
          key,
          cnt,
          window,
          model.first_q,
          clear
      );
      report.check_equal({where, " service_o"}, 64'(service), 64'(model.service));
      report.check_equal({where, " early_o"}, 64'(early), 64'(model.early));
      report.check_equal({where, " badkey_o"}, 64'(badkey), 64'(model.badkey));
      report.check_equal({where, " first_o"}, 64'(first), 64'(model.first_q));
    end else begin
      report.checks += 4;
    end
  endfunction

  initial begin
    int unsigned seed;
    int unsigned num_cycles;
    int unsigned valid_rate;
    int unsigned en_rate;
    report = new("wdog_key");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 100000;
    void'($urandom(seed));
    model = new();
    model.reset();
    cycles = 0;
    resets = 0;
    {row_first, row_repeat, row_service, row_order, row_value} = '0;
    {at_window, above_window, at_one, at_zero, window_zero, window_high} = '0;
    {clear_with_first, keys_disabled, services, earlies, badkeys} = '0;
    valid_rate = 30;
    en_rate = 90;
    rst_n = 1'b0;
    en = 1'b0;
    key_valid = 1'b0;
    key = '0;
    cnt = '0;
    window = '0;
    clear = 1'b0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    window = pick_window();
    while (cycles < longint'(num_cycles)) begin
      // Inputs of the coming edge, then (once settled) the combinational
      // judgments and first_o against the model.
      if ($urandom_range(0, 127) == 0) valid_rate = $urandom_range(5, 90);
      if ($urandom_range(0, 127) == 0) en_rate = $urandom_range(60, 100);
      if ($urandom_range(0, 15) == 0) window = pick_window();
      en = $urandom_range(0, 99) < en_rate;
      key_valid = $urandom_range(0, 99) < valid_rate;
      key = pick_key();
      cnt = pick_cnt(window);
      clear = $urandom_range(0, 11) == 0;
      #1;
      model.judge(en, key_valid, key, cnt, window);
      compare(cycles);
      tally();
      if ($urandom_range(0, 1999) == 0) begin
        rst_n = 1'b0;
        resets++;
        model.reset();
        model.judge(en, key_valid, key, cnt, window);
        #1 compare(cycles);
        repeat ($urandom_range(1, 3)) @(negedge clk);
        #1 compare(cycles);
        rst_n = 1'b1;
      end
      @(posedge clk);
      cycles++;
      model.step(en, key_valid, key, clear);
      @(negedge clk);
    end
    report.finish($sformatf(
                  {
                    ", %0d cycles, %0d resets; judged: %0d first keys, %0d repeated first keys,",
                    " %0d second keys in order, %0d out of order, %0d wrong values; second keys",
                    " at W %0d, at W + 1 %0d, at 1 %0d, at 0 %0d, with W = 0 %0d, with W >= cnt %0d;",
                    " %0d clears with a first key, %0d keys while disabled; %0d services,",
                    " %0d early, %0d bad keys"
                  },
                  cycles,
                  resets,
                  row_first,
                  row_repeat,
                  row_service,
                  row_order,
                  row_value,
                  at_window,
                  above_window,
                  at_one,
                  at_zero,
                  window_zero,
                  window_high,
                  clear_with_first,
                  keys_disabled,
                  services,
                  earlies,
                  badkeys
                  ),
                  row_first > 0 && row_repeat > 0 && row_service > 0 && row_order > 0 &&
                      row_value > 0 && at_window > 0 && above_window > 0 && at_one > 0 &&
                      at_zero > 0 && window_zero > 0 && window_high > 0 && clear_with_first > 0 &&
                      keys_disabled > 0 && services > 0 && earlies > 0 && badkeys > 0 && resets > 0);
  end

endmodule
