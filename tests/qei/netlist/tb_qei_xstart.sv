// Netlist test from unknown values (Icarus, the platform's cell models): every
// input and flop starts unknown; from the asynchronous reset assertion on,
// every output must be known in every cycle, through idle cycles, register
// reads and writes and four x4 counts whose results are worked out by hand.
`timescale 1ns / 1ps
module tb_qei_xstart;

  localparam real HALF_PERIOD = 1.25;
  localparam real DRIVE_DELAY = 0.2;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned RELEASE_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 50;
  // Each encoder state lasts well over N x P + 2 clocks (N 3, P 1 after reset).
  localparam int unsigned STATE_CYCLES = 20;
  localparam int unsigned MAX_REPORTS = 10;

  // Register offsets and values from the specification's register map.
  localparam logic [11:0] A_CTRL = 12'h000;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_POS = 12'h014;
  localparam logic [11:0] A_CMP = 12'h01C;
  localparam logic [11:0] A_CMP_SHADOW = 12'h020;
  localparam logic [11:0] A_CMP_PW = 12'h024;
  localparam logic [11:0] A_ID = 12'h048;
  localparam logic [11:0] A_UNMAPPED = 12'h04C;
  localparam logic [31:0] ID_VALUE = 32'h5145_0100;
  localparam logic [31:0] CTRL_EN = 32'h0000_0001;  // MODE 0: x4
  localparam logic [31:0] CTRL_CMP_EN = 32'h0000_2000;
  localparam logic [31:0] STATUS_CMP = 32'h0000_0020;
  localparam logic [31:0] CMP_VALUE = 32'd4;
  localparam logic [15:0] PULSE_WIDTH = 16'd2;  // cmp_o high WIDTH + 1 cycles
  // One x4 turn forwards, {A, B}: 00 -> 10 -> 11 -> 01 -> 00, four up counts.
  localparam int unsigned TURN_STEPS = 4;
  localparam logic [2*TURN_STEPS-1:0] TURN = {2'b00, 2'b01, 2'b11, 2'b10};

  logic clk = 1'b0;
  logic rst_n;
  logic enc_a;
  logic enc_b;
  logic enc_z;
  logic [49:0] reg_req;  // {valid, write, addr[11:0], wdata[31:0], wstrb[3:0]}
  wire [33:0] reg_rsp;  // {valid, rdata[31:0], error}
  wire irq;
  wire cmp;

  int unsigned errors = 0;
  int unsigned checked_cycles = 0;
  int unsigned unknown_checks = 0;
  int unsigned checks_of_known = 0;
  string known_verdict;
  int unsigned cmp_high_cycles = 0;
  int unsigned cmp_pulses = 0;
  logic cmp_before = 1'b0;
  bit checking = 1'b0;

  qei dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .enc_a_i  (enc_a),
      .enc_b_i  (enc_b),
      .enc_z_i  (enc_z),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .irq_o    (irq),
      .cmp_o    (cmp)
  );

  always #HALF_PERIOD clk = !clk;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR t=%0t: %s", $time, message);
  endfunction

  function automatic void check_known(string when);
    checks_of_known++;
    if ((^{reg_rsp, irq, cmp}) === 1'bx) begin
      unknown_checks++;
      report($sformatf("%s: unknown output: reg_rsp_o %h irq_o %b cmp_o %b", when, reg_rsp, irq, cmp
             ));
    end
  endfunction

  // Every output is known in every cycle once reset was asserted; the
  // compare pulses are counted on the way.
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      check_known("cycle");
      if (irq !== 1'b0) report("irq_o high with IRQ_EN 0");
      if (cmp === 1'b1) cmp_high_cycles++;
      if (cmp === 1'b1 && cmp_before !== 1'b1) cmp_pulses++;
      cmp_before = cmp;
    end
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
    rst_n   = 1'bx;
    enc_a   = 1'bx;
    enc_b   = 1'bx;
    enc_z   = 1'bx;
    reg_req = 'x;
    // Reset asserted between edges: the outputs must settle without a clock.
    #(3 * HALF_PERIOD);
    rst_n = 1'b0;
    {enc_z, enc_b, enc_a} = 3'b000;  // the default CFG's idle levels
    reg_req = '0;
    #DRIVE_DELAY;
    check_known("reset asserted, no edge yet");
    if ({reg_rsp[33], irq, cmp} !== 3'b000) report("reg_rsp_o.valid, irq_o or cmp_o high in reset");
    checking = 1'b1;
    repeat (RESET_CYCLES) next_cycle();
    rst_n = 1'b1;
    repeat (RELEASE_CYCLES) next_cycle();
    repeat (IDLE_CYCLES) next_cycle();
    if (reg_rsp[33] !== 1'b0) report("a response with no request");
    read_check(A_ID, ID_VALUE, 1'b0);
    read_check(A_POS, 32'd0, 1'b0);
    read_check(A_UNMAPPED, 32'd0, 1'b1);
    // Compare at 4, written straight to CMP (CMP_SHD 0), a 3-cycle pulse.
    write_ok(A_CMP_PW, 32'(PULSE_WIDTH));
    write_ok(A_CMP_SHADOW, CMP_VALUE);
    read_check(A_CMP, CMP_VALUE, 1'b0);
    write_ok(A_CTRL, CTRL_EN | CTRL_CMP_EN);
    repeat (STATE_CYCLES) next_cycle();
    for (int step = 0; step < TURN_STEPS; step++) begin
      {enc_a, enc_b} = TURN[2*step+:2];
      repeat (STATE_CYCLES) next_cycle();
    end
    read_check(A_POS, 32'd4, 1'b0);
    read_check(A_STATUS, STATUS_CMP, 1'b0);
    repeat (IDLE_CYCLES) next_cycle();
    if (cmp_pulses != 1 || cmp_high_cycles != 32'(PULSE_WIDTH) + 1) begin
      report($sformatf(
             "cmp_o: %0d pulses, %0d cycles high; hand values 1 and %0d",
             cmp_pulses,
             cmp_high_cycles,
             PULSE_WIDTH + 1
             ));
    end
    known_verdict = (unknown_checks == 0) ? "known" : "UNKNOWN";
    $display(
        "xstart: %0d cycles checked, outputs %s after reset (%0d of %0d checks unknown), cmp_o %0d pulse of %0d cycles, %0d errors",
        checked_cycles, known_verdict, unknown_checks, checks_of_known, cmp_pulses,
        cmp_high_cycles, errors);
    if (errors == 0) $display("TEST PASSED: netlist from unknown values");
    else $display("TEST FAILED: netlist from unknown values, %0d errors", errors);
    $finish;
  end

endmodule
