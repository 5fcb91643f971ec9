// Netlist test from unknown values (Icarus, the platform's cell models): every
// input and flop starts unknown; the asynchronous reset turns every side off
// with no clock edge, and from then on every output must be known in every
// cycle, through idle cycles, register accesses, one channel's waveform and
// the asynchronous trip with the clock stopped, against hand values.
`timescale 1ns / 1ps
module tb_pwm_xstart;

  localparam real HALF_PERIOD = 1.25;
  localparam real DRIVE_DELAY = 0.2;
  localparam real STOPPED_TIME = 5.0;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned RELEASE_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 50;
  localparam int unsigned SETTLE_CYCLES = 300;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned NUM_CH = 3;  // the default CFG
  localparam int unsigned NUM_TRIP = 2;

  // Register offsets and fields from the specification's register map.
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_PERIOD = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h01C;
  localparam logic [11:0] A_UNMAPPED = 12'h038;
  localparam logic [11:0] A_CH0 = 12'h100;
  localparam logic [11:0] C_CMPA = 12'h000;
  localparam logic [11:0] C_CH_CTRL = 12'h008;
  localparam logic [11:0] C_AQ_A = 12'h00C;
  localparam logic [11:0] C_DB_DELAY = 12'h014;
  localparam logic [31:0] ID_VALUE = 32'h5057_2301;  // "PW", 2 trips, 3 channels, 1
  localparam logic [31:0] CTRL_EN = 32'h01;
  localparam logic [31:0] CTRL_PRD_IMM = 32'h08;
  localparam logic [31:0] CTRL_OE = 32'h40;
  localparam logic [31:0] LOADA_IMMEDIATE = 32'h3;
  localparam logic [31:0] AQ_ZERO_SET_CAU_CLEAR = 32'h12;
  localparam logic [31:0] MIN_DEAD_BOTH = {6'd0, 10'd8, 6'd0, 10'd8};  // RED = FED = 8
  // After the run and the trip: ZERO, PERIOD, the one-shot latch OST and
  // TRIP of input 0 (no filter), nothing else.
  localparam logic [31:0] STATUS_AFTER_TRIP = 32'h0001_0007;
  // Up mode, period 100 clocks, CMPA 40: aq_a high 40 cycles of each period;
  // with 8 clocks of dead band the high side is on 32 cycles and the low
  // side 52, one turn-on each per period (Architecture, Dead band and
  // Interlock, worked by hand).
  localparam logic [31:0] PRD = 32'd99;
  localparam logic [31:0] CMPA = 32'd40;
  localparam int unsigned PERIODS = 10;
  localparam int unsigned PERIOD_CYCLES = 100;
  localparam int unsigned HI_ON_CYCLES = 32;
  localparam int unsigned LO_ON_CYCLES = 52;

  logic clk = 1'b0;
  bit clk_enable = 1'b1;
  logic rst_n;
  logic [49:0] reg_req;  // {valid, write, addr[11:0], wdata[31:0], wstrb[3:0]}
  logic [NUM_TRIP-1:0] trip;
  logic sync_in;
  wire [33:0] reg_rsp;  // {valid, rdata[31:0], error}
  wire sync_out;
  wire [NUM_CH-1:0] pwm_hi;
  wire [NUM_CH-1:0] pwm_lo;
  wire [1:0] soc;
  wire irq;

  int unsigned errors = 0;
  int unsigned checked_cycles = 0;
  int unsigned unknown_checks = 0;
  int unsigned checks_of_known = 0;
  string known_verdict;
  bit checking = 1'b0;
  bit measuring = 1'b0;
  int unsigned hi_cycles = 0;
  int unsigned lo_cycles = 0;
  int unsigned hi_rises = 0;
  int unsigned lo_rises = 0;
  logic hi_before = 1'b0;
  logic lo_before = 1'b0;

  pwm dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .trip_i   (trip),
      .sync_i   (sync_in),
      .sync_o   (sync_out),
      .pwm_hi_o (pwm_hi),
      .pwm_lo_o (pwm_lo),
      .soc_o    (soc),
      .irq_o    (irq)
  );

  always #HALF_PERIOD if (clk_enable) clk = !clk;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR t=%0t: %s", $time, message);
  endfunction

  function automatic void check_known(string when);
    checks_of_known++;
    if ((^{reg_rsp, sync_out, pwm_hi, pwm_lo, soc, irq}) === 1'bx) begin
      unknown_checks++;
      report($sformatf(
             "%s: unknown output: reg_rsp_o %h sync_o %b pwm_hi_o %b pwm_lo_o %b soc_o %b irq_o %b",
             when,
             reg_rsp,
             sync_out,
             pwm_hi,
             pwm_lo,
             soc,
             irq
             ));
    end
  endfunction

  // Every output is known in every cycle once reset was asserted, no pair
  // has both sides on, and channel 0's sides are measured on the way.
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      check_known("cycle");
      if ((pwm_hi & pwm_lo) !== '0)
        report($sformatf("hi %b and lo %b on together", pwm_hi, pwm_lo));
      if (irq !== 1'b0) report("irq_o high with IRQ_EN 0");
      if (soc !== 2'b00) report("soc_o high with SOCA and SOCB off");
      if (pwm_hi[NUM_CH-1:1] !== '0) report("the high side of an unprogrammed channel on");
    end
    // With OE set, the unprogrammed channels' aq_a stays 0: their low sides
    // are on (complementary dead band).
    if (measuring) begin
      if (pwm_lo[NUM_CH-1:1] !== '1) report("the low side of an unprogrammed channel off");
      hi_cycles += 32'(pwm_hi[0] === 1'b1);
      lo_cycles += 32'(pwm_lo[0] === 1'b1);
      hi_rises += 32'(pwm_hi[0] === 1'b1 && hi_before !== 1'b1);
      lo_rises += 32'(pwm_lo[0] === 1'b1 && lo_before !== 1'b1);
    end
    hi_before = pwm_hi[0];
    lo_before = pwm_lo[0];
  end

  task automatic next_cycle();
    @(negedge clk);
    #DRIVE_DELAY;
  endtask

  // One request, presented for one edge; its response is read in the next
  // cycle (the response register of the bus).
  task automatic bus_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    reg_req = {1'b1, write, addr, wdata, write ? 4'hF : 4'h0};
    next_cycle();
    reg_req = '0;
    if (reg_rsp[33] !== 1'b1) report($sformatf("no response to the access of 0x%h", addr));
    rdata = reg_rsp[32:1];
    error = reg_rsp[0];
    next_cycle();
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    bus_access(1'b1, addr, wdata, rdata, error);
    if (error !== 1'b0) report($sformatf("write of 0x%h answered with error %b", addr, error));
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] want, input bit want_error);
    logic [31:0] rdata;
    logic error;
    bus_access(1'b0, addr, '0, rdata, error);
    if (rdata !== want || error !== want_error) begin
      report(
          $sformatf(
          "read of 0x%h: %h error %b, hand value %h error %b", addr, rdata, error, want, want_error
          ));
    end
  endtask

  initial begin
    rst_n = 1'bx;
    reg_req = 'x;
    trip = 'x;
    sync_in = 1'bx;
    // Reset asserted between edges: every side off, every output known,
    // with no clock edge.
    #(3 * HALF_PERIOD);
    rst_n = 1'b0;
    reg_req = '0;
    trip = '0;
    sync_in = 1'b0;
    #DRIVE_DELAY;
    check_known("reset asserted, no edge yet");
    if (pwm_hi !== '0 || pwm_lo !== '0) report("a side on in reset before any clock edge");
    checking = 1'b1;
    repeat (RESET_CYCLES) next_cycle();
    rst_n = 1'b1;
    repeat (RELEASE_CYCLES + IDLE_CYCLES) next_cycle();
    if (reg_rsp[33] !== 1'b0) report("a response with no request");
    if (pwm_hi !== '0 || pwm_lo !== '0) report("a side on after reset with OE 0");
    read_check(A_ID, ID_VALUE, 1'b0);
    read_check(A_UNMAPPED, 32'd0, 1'b1);
    read_check(A_CH0 + C_DB_DELAY, MIN_DEAD_BOTH, 1'b0);
    // Channel 0: set at zero, clear at compare A up, active-high
    // complementary dead band of the minimum; period and compare immediate.
    write_ok(A_CTRL, CTRL_PRD_IMM | CTRL_OE);
    write_ok(A_PERIOD, PRD);
    write_ok(A_CH0 + C_CH_CTRL, LOADA_IMMEDIATE);
    write_ok(A_CH0 + C_CMPA, CMPA);
    write_ok(A_CH0 + C_AQ_A, AQ_ZERO_SET_CAU_CLEAR);
    write_ok(A_CTRL, CTRL_EN | CTRL_PRD_IMM | CTRL_OE);
    repeat (SETTLE_CYCLES) next_cycle();
    measuring = 1'b1;
    repeat (PERIODS * PERIOD_CYCLES) next_cycle();
    measuring = 1'b0;
    if (hi_cycles != PERIODS * HI_ON_CYCLES || lo_cycles != PERIODS * LO_ON_CYCLES
        || hi_rises != PERIODS || lo_rises != PERIODS) begin
      report($sformatf(
             "channel 0 over %0d periods: hi on %0d cycles (%0d turn-ons), lo on %0d (%0d); hand values %0d (%0d), %0d (%0d)",
             PERIODS,
             hi_cycles,
             hi_rises,
             lo_cycles,
             lo_rises,
             PERIODS * HI_ON_CYCLES,
             PERIODS,
             PERIODS * LO_ON_CYCLES,
             PERIODS
             ));
    end
    // Asynchronous trip with the clock stopped: every side off at once.
    // Stopped while channel 0's high side and the other low sides are on.
    @(negedge clk);
    for (int cycle = 0; cycle < PERIOD_CYCLES && pwm_hi[0] !== 1'b1; cycle++) @(negedge clk);
    clk_enable = 1'b0;
    #(STOPPED_TIME);
    if (pwm_hi[0] !== 1'b1 || pwm_lo[NUM_CH-1:1] !== '1) begin
      report($sformatf(
             "hi %b lo %b before the trip: not the sides the check needs on", pwm_hi, pwm_lo));
    end
    trip[0] = 1'b1;
    #(STOPPED_TIME);
    check_known("trip with the clock stopped");
    if (pwm_hi !== '0 || pwm_lo !== '0) report("a side on with trip_i[0] high and no clock");
    clk_enable = 1'b1;
    repeat (IDLE_CYCLES) next_cycle();
    trip[0] = 1'b0;
    // The one-shot latch (OST_EN set from reset) keeps every side off.
    repeat (IDLE_CYCLES) next_cycle();
    if (pwm_hi !== '0 || pwm_lo !== '0) report("a side on with the one-shot trip latched");
    read_check(A_STATUS, STATUS_AFTER_TRIP, 1'b0);
    known_verdict = (unknown_checks == 0) ? "known" : "UNKNOWN";
    $display(
        "xstart: %0d cycles checked, outputs %s after reset (%0d of %0d checks unknown), channel 0 hi %0d lo %0d cycles on in %0d periods, %0d errors",
        checked_cycles, known_verdict, unknown_checks, checks_of_known, hi_cycles, lo_cycles,
        PERIODS, errors);
    if (errors == 0) $display("TEST PASSED: netlist from unknown values");
    else $display("TEST FAILED: netlist from unknown values, %0d errors", errors);
    $finish;
  end

endmodule
