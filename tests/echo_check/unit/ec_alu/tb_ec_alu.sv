// Unit bench of ec_alu: the sixteen functions against an integer model over
// corner operands, corner immediates, every shift amount and random vectors.
module tb_ec_alu;

  localparam int unsigned NUM_RANDOM = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned NUM_FUNCS = 16;

  localparam logic [15:0] CORNER_OPERANDS[13] = '{
      16'h0000,
      16'h0001,
      16'hFFFF,
      16'h7FFF,
      16'h8000,
      16'h8001,
      16'hFFFE,
      16'h7FFE,
      16'h0002,
      16'h5555,
      16'hAAAA,
      16'h000F,
      16'h0FFF
  };
  localparam logic [11:0] CORNER_IMMS[12] = '{
      12'h000,
      12'h001,
      12'h7FF,
      12'h800,
      12'hFFF,
      12'h7FE,
      12'h801,
      12'hFFE,
      12'h555,
      12'hAAA,
      12'h00F,
      12'hF00
  };

  logic clk;
  ec_pkg::alu_func_e func;
  ec_pkg::data_t operand;
  ec_pkg::imm_t imm;
  ec_pkg::data_t result;
  logic zero;

  int unsigned func_checks[NUM_FUNCS];
  ec_tb_pkg::ec_tb_report results = new(MAX_REPORTS);

  ec_alu u_dut (
      .func_i   (func),
      .operand_i(operand),
      .imm_i    (imm),
      .result_o (result),
      .zero_o   (zero)
  );

  ec_tb_clock u_clock (
      .run_i           (1'b1),
      .watchdog_limit_i(WATCHDOG_CYCLES),
      .clk_o           (clk)
  );

  // Applies one vector, lets the combinational logic settle, compares.
  task automatic apply_and_check(int func_code, logic [15:0] op_value, logic [11:0] imm_value);
    logic [15:0] expected;
    @(negedge clk);
    func = ec_pkg::alu_func_e'(func_code[3:0]);
    operand = op_value;
    imm = imm_value;
    #1;
    expected = ec_alu_model_pkg::alu_model(func_code, op_value, imm_value);
    results.checks += 2;
    func_checks[func_code]++;
    if (result !== expected || zero !== (expected == 16'h0000)) begin
      results.error($sformatf(
                    "func %0d operand %h imm %h: result %h zero %b, expected %h zero %b",
                    func_code,
                    op_value,
                    imm_value,
                    result,
                    zero,
                    expected,
                    expected == 16'h0000
                    ));
    end
  endtask

  function automatic logic [15:0] pick_operand();
    case ($urandom_range(
        3, 0
    ))
      0: return CORNER_OPERANDS[$urandom_range($size(CORNER_OPERANDS)-1, 0)];
      1: return 16'($urandom_range(16, 0));
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic logic [11:0] pick_imm();
    case ($urandom_range(
        3, 0
    ))
      0: return CORNER_IMMS[$urandom_range($size(CORNER_IMMS)-1, 0)];
      1: return 12'($urandom_range(15, 0)) | (12'($urandom) & 12'hFF0);
      default: return 12'($urandom);
    endcase
  endfunction

  initial begin
    int seed;
    process stimulus;
    foreach (func_checks[k]) func_checks[k] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stimulus = process::self();
    stimulus.srandom(seed);
    $display("tb_ec_alu: seed %0d", seed);

    // Corner operands against corner immediates, every function.
    for (int func_code = 0; func_code < NUM_FUNCS; func_code++) begin
      foreach (CORNER_OPERANDS[op_index]) begin
        foreach (CORNER_IMMS[imm_index]) begin
          apply_and_check(func_code, CORNER_OPERANDS[op_index], CORNER_IMMS[imm_index]);
        end
      end
    end

    // Every shift amount 0..15 through imm[3:0], with the upper immediate
    // bits clear and set (they must not change a shift, BTST or the low
    // nibble that LUI takes from the operand).
    for (int func_code = 0; func_code < NUM_FUNCS; func_code++) begin
      for (int shamt = 0; shamt < 16; shamt++) begin
        foreach (CORNER_OPERANDS[op_index]) begin
          apply_and_check(func_code, CORNER_OPERANDS[op_index], 12'(shamt));
          apply_and_check(func_code, CORNER_OPERANDS[op_index], 12'hFF0 | 12'(shamt));
          apply_and_check(func_code, CORNER_OPERANDS[op_index], 12'h7F0 | 12'(shamt));
        end
      end
    end

    // One-hot operands under BTST and the shifts: each bit position.
    for (int bit_index = 0; bit_index < 16; bit_index++) begin
      for (int shamt = 0; shamt < 16; shamt++) begin
        apply_and_check(int'(ec_pkg::ALU_BTST), 16'(1) << bit_index, 12'(shamt));
        apply_and_check(int'(ec_pkg::ALU_BTST), ~(16'(1) << bit_index), 12'(shamt));
        apply_and_check(int'(ec_pkg::ALU_SRA), 16'(1) << bit_index, 12'(shamt));
      end
    end

    // Random vectors.
    for (int vector = 0; vector < NUM_RANDOM; vector++) begin
      apply_and_check(int'($urandom_range(NUM_FUNCS - 1, 0)), pick_operand(), pick_imm());
    end

    for (int func_code = 0; func_code < NUM_FUNCS; func_code++) begin
      if (func_checks[func_code] == 0) begin
        results.error($sformatf("function %0d never checked", func_code));
      end
    end
    results.finish($sformatf(", seed %0d", seed));
  end

endmodule
