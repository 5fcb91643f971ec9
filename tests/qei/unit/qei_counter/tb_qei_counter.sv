// Unit bench of qei_counter: random counts, loads and index resets in every
// reset mode with MAX small (wraps both ways every few counts), random,
// 0 and all ones, and MAX set below the position; registers and the
// combinational outputs compared every cycle; reset in operation.
module tb_qei_counter;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;

  logic clk;
  logic rst_n;
  logic count_up;
  logic count_dn;
  logic [1:0] rmode;
  logic [31:0] max;
  logic idx_reset;
  logic load;
  logic [31:0] load_value;
  logic [31:0] pos;
  logic [31:0] through;
  logic dir;
  logic dir_next;
  logic ovf;
  logic unf;
  logic dir_chg;

  qei_counter dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .count_up_i  (count_up),
      .count_dn_i  (count_dn),
      .rmode_i     (rmode),
      .max_i       (max),
      .idx_reset_i (idx_reset),
      .load_i      (load),
      .load_value_i(load_value),
      .pos_o       (pos),
      .through_o   (through),
      .dir_o       (dir),
      .dir_next_o  (dir_next),
      .ovf_o       (ovf),
      .unf_o       (unf),
      .dir_chg_o   (dir_chg)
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

  cmn_tb_pkg::cmn_tb_report report;
  qei_tb_model_pkg::qei_counter_model model;

  longint unsigned cycles;
  longint unsigned resets;
  longint unsigned overflows;
  longint unsigned underflows;
  longint unsigned load_with_count;
  longint unsigned load_with_reset;
  longint unsigned reset_with_count;
  longint unsigned above_max;

  function automatic logic [31:0] pick_max();
    case ($urandom_range(
        0, 7
    ))
      0: return 32'hFFFF_FFFF;
      1: return 32'd0;
      2: return $urandom();
      3: return 32'd1;
      default: return 32'($urandom_range(2, 12));
    endcase
  endfunction

  function automatic logic [31:0] pick_value();
    case ($urandom_range(
        0, 5
    ))
      0: return 32'd0;
      1: return max;
      2: return 32'hFFFF_FFFF;
      3: return $urandom();
      4: return max + 32'($urandom_range(1, 3));
      default: return 32'($urandom_range(0, 12));
    endcase
  endfunction

  initial begin
    int unsigned seed;
    int unsigned num_cycles;
    int unsigned bias;
    report = new("qei_counter");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", num_cycles)) num_cycles = 100000;
    void'($urandom(seed));
    model = new();
    cycles = 0;
    resets = 0;
    overflows = 0;
    underflows = 0;
    load_with_count = 0;
    load_with_reset = 0;
    reset_with_count = 0;
    above_max = 0;
    rst_n = 1'b0;
    count_up = 1'b0;
    count_dn = 1'b0;
    rmode = 2'd0;
    max = 32'd5;
    idx_reset = 1'b0;
    load = 1'b0;
    load_value = '0;
    bias = 50;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycles < longint'(num_cycles)) begin
      // Direction runs of random length, counts in most cycles.
      if ($urandom_range(0, 63) == 0) bias = $urandom_range(0, 100);
      count_up = 1'b0;
      count_dn = 1'b0;
      if ($urandom_range(0, 3) != 0) begin
        if ($urandom_range(0, 99) < bias) count_up = 1'b1;
        else count_dn = 1'b1;
      end
      if ($urandom_range(0, 499) == 0) rmode = 2'($urandom_range(0, 3));
      if ($urandom_range(0, 399) == 0) max = pick_max();
      idx_reset = $urandom_range(0, 29) == 0;
      load = $urandom_range(0, 39) == 0;
      load_value = load ? pick_value() : 32'($urandom());
      if ($urandom_range(0, 9999) == 0) begin
        rst_n = 1'b0;
        resets++;
        model.reset();
        #2;
      end else begin
        rst_n = 1'b1;
      end
      #1;
      model.eval(count_up, count_dn, rmode, max);
      @(posedge clk);
      cycles++;
      report.check_equal($sformatf("cycle %0d pos_o", cycles), 64'(pos), 64'(model.pos));
      report.check_equal($sformatf("cycle %0d dir_o", cycles), 64'(dir), 64'(model.dir));
      if (rst_n) begin
        report.check_equal($sformatf("cycle %0d through_o", cycles), 64'(through),
                           64'(model.through));
        report.check_equal($sformatf("cycle %0d dir_next_o", cycles), 64'(dir_next),
                           64'(model.dir_next));
        report.check_equal($sformatf("cycle %0d ovf_o", cycles), 64'(ovf), 64'(model.ovf));
        report.check_equal($sformatf("cycle %0d unf_o", cycles), 64'(unf), 64'(model.unf));
        report.check_equal($sformatf("cycle %0d dir_chg_o", cycles), 64'(dir_chg),
                           64'(model.dir_chg));
        if (model.ovf) overflows++;
        if (model.unf) underflows++;
        if (model.load_pend && (count_up || count_dn)) load_with_count++;
        if (model.load_pend && idx_reset) load_with_reset++;
        if (!model.load_pend && idx_reset && (count_up || count_dn)) reset_with_count++;
        if (rmode != 2'd0 && model.base > max) above_max++;
        model.step(count_up, count_dn, idx_reset, load, load_value);
      end else begin
        model.reset();
      end
      @(negedge clk);
    end
    report.finish($sformatf(
                  {
                    ", %0d cycles, %0d resets in operation, %0d overflows, %0d underflows,",
                    " %0d loads with a count, %0d loads with an index reset,",
                    " %0d index resets with a count, %0d cycles above MAX"
                  },
                  cycles,
                  resets,
                  overflows,
                  underflows,
                  load_with_count,
                  load_with_reset,
                  reset_with_count,
                  above_max
                  ),
                  overflows > 0 && underflows > 0 && load_with_count > 0 && load_with_reset > 0 &&
                      reset_with_count > 0 && above_max > 0);
  end

endmodule
