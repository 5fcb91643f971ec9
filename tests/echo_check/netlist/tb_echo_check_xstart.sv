// Netlist test from unknown values (Icarus, the platform's cell models): every
// input and flop starts unknown; once reset is asserted every control output
// must be known in every cycle, through a program load, a switch and a loop
// whose OUT0 values (6, 7, 8, ...) are worked out by hand from the program.
`timescale 1ns / 1ps
module tb_echo_check_xstart;

  localparam real HALF_PERIOD = 1.25;
  localparam real DRIVE_DELAY = 0.2;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned SYNC_CYCLES = 3;
  localparam int unsigned ACK_WAIT_CYCLES = 12;
  localparam int unsigned RUN_CYCLES = 120;
  localparam int unsigned WORDS = 64;
  localparam logic [15:0] FIRST_OUT0 = 16'd6;
  localparam logic [15:0] LEAST_LAST_OUT0 = 16'd12;

  // ALU codes and addresses of the architecture's tables.
  localparam logic [3:0] F_ADD = 4'd0;
  localparam logic [3:0] F_AND = 4'd3;
  localparam logic [3:0] F_LDI = 4'd9;
  localparam logic [4:0] R0 = 5'd0;
  localparam logic [4:0] R1 = 5'd1;
  localparam logic [4:0] R3 = 5'd3;
  localparam logic [4:0] R15 = 5'd15;
  localparam logic [4:0] OUT0 = 5'd24;

  logic clk = 1'b0;
  logic rst_n;
  logic [39:0] prog_req;
  logic [8:0] cfg_req;
  logic [127:0] in_vec;
  wire prog_err;
  wire cfg_ack;
  wire [127:0] out_vec;
  wire fault;
  wire [3:0] fault_cause;

  int unsigned errors = 0;
  int unsigned checked_cycles = 0;
  bit checking = 1'b0;

  echo_check dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .prog_req_i   (prog_req),
      .prog_err_o   (prog_err),
      .cfg_req_i    (cfg_req),
      .cfg_ack_o    (cfg_ack),
      .in_i         (in_vec),
      .out_o        (out_vec),
      .fault_o      (fault),
      .fault_cause_o(fault_cause)
  );

  always #HALF_PERIOD clk = !clk;

  function automatic logic [31:0] word(logic [5:0] target, logic [3:0] func, logic [4:0] wa,
                                       logic [4:0] ra, logic [11:0] imm);
    return {target, func, wa, ra, imm};
  endfunction

  // Loop: PC1 writes OUT0 = R1 + 1, PC2 increments R1, PC3 (a zero result)
  // branches back to PC1; PC0 sets R1 = 5 once. Every other word falls
  // through, so no unloaded word is ever fetched.
  function automatic logic [31:0] program_word(int addr);
    case (addr)
      0: return word(6'd0, F_LDI, R1, R0, 12'd5);
      1: return word(6'd0, F_ADD, OUT0, R1, 12'd1);
      2: return word(6'd0, F_ADD, R1, R1, 12'd1);
      3: return word(6'd1, F_AND, R3, R0, 12'd0);
      default: return word(6'd0, F_LDI, R15, R0, 12'd1);
    endcase
  endfunction

  function automatic void report(string message);
    errors++;
    if (errors <= 10) $display("ERROR t=%0t: %s", $time, message);
  endfunction

  // Every control output is known in every cycle once reset was asserted.
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      if ((^{out_vec, fault, fault_cause, cfg_ack, prog_err}) === 1'bx) begin
        report($sformatf(
               "unknown output: out_o %h fault_o %b fault_cause_o %b cfg_ack_o %b prog_err_o %b",
               out_vec,
               fault,
               fault_cause,
               cfg_ack,
               prog_err
               ));
      end
      if (fault !== 1'b0) report("fault_o high without an upset");
    end
  end

  task automatic next_cycle();
    @(negedge clk);
    #DRIVE_DELAY;
  endtask

  initial begin
    logic [15:0] last_out0;
    int unsigned changes;
    rst_n = 1'bx;
    prog_req = 'x;
    cfg_req = 'x;
    in_vec = 'x;
    // Reset asserted between edges: the outputs must settle without a clock.
    #(3 * HALF_PERIOD);
    rst_n = 1'b0;
    prog_req = '0;
    cfg_req = '0;
    in_vec = '0;
    #DRIVE_DELAY;
    checking = 1'b1;
    if (out_vec !== '0) report($sformatf("out_o %h not SAFE_OUT at reset", out_vec));
    repeat (RESET_CYCLES) next_cycle();
    rst_n = 1'b1;
    repeat (SYNC_CYCLES) next_cycle();
    for (int addr = 0; addr < WORDS; addr++) begin
      prog_req = {1'b1, 1'b0, 6'(addr), program_word(addr)};
      next_cycle();
    end
    prog_req = '0;
    // Switch to bank 0 at entry 0, no clear.
    cfg_req  = {1'b1, 1'b0, 6'd0, 1'b0};
    for (int cycle = 0; cycle < ACK_WAIT_CYCLES && cfg_ack !== 1'b1; cycle++) next_cycle();
    if (cfg_ack !== 1'b1) report("no cfg_ack_o after the switch request");
    cfg_req   = '0;
    last_out0 = out_vec[15:0];
    changes   = 0;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      next_cycle();
      if (out_vec[127:16] !== '0) report($sformatf("out_o[7:1] %h moved", out_vec[127:16]));
      if (out_vec[15:0] !== last_out0) begin
        if (out_vec[15:0] !== ((changes == 0) ? FIRST_OUT0 : last_out0 + 16'd1)) begin
          report($sformatf("OUT0 %0d after %0d", out_vec[15:0], last_out0));
        end
        changes++;
        last_out0 = out_vec[15:0];
      end
    end
    if (last_out0 < LEAST_LAST_OUT0) report($sformatf("OUT0 only reached %0d", last_out0));
    $display("xstart: %0d cycles checked, OUT0 changed %0d times, last %0d, %0d errors",
             checked_cycles, changes, last_out0, errors);
    if (errors == 0) $display("TEST PASSED: netlist from unknown values");
    else $display("TEST FAILED: netlist from unknown values, %0d errors", errors);
    $finish;
  end

endmodule
