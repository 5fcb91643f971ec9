// echo-check ALU: the sixteen functions of the instruction set, purely
// combinational. One instance sits in the pipeline's EX stage and one in
// the checker, so both machines compute every result independently.
module ec_alu (
    input  ec_pkg::alu_func_e func_i,
    input  ec_pkg::data_t     operand_i,
    input  ec_pkg::imm_t      imm_i,
    output ec_pkg::data_t     result_o,
    output logic              zero_o
);

  ec_pkg::data_t simm;
  logic [ec_pkg::SHAMT_W-1:0] shamt;
  logic less_signed;
  logic less_unsigned;
  ec_pkg::data_t result;

  assign simm = ec_pkg::sign_extend_imm(imm_i);
  assign shamt = imm_i[ec_pkg::SHAMT_W-1:0];

  // One signed and one unsigned comparator, shared by SLT, MIN and MAX.
  assign less_signed = $signed(operand_i) < $signed(simm);
  assign less_unsigned = operand_i < simm;

  // Every function is computed in parallel; the function code only drives
  // the final select, which keeps the EX path to one mux level after the
  // slowest operator (the adders).
  always_comb begin
    unique case (func_i)
      ec_pkg::ALU_ADD:  result = operand_i + simm;
      ec_pkg::ALU_SUB:  result = operand_i - simm;
      ec_pkg::ALU_RSUB: result = simm - operand_i;
      ec_pkg::ALU_AND:  result = operand_i & simm;
      ec_pkg::ALU_OR:   result = operand_i | simm;
      ec_pkg::ALU_XOR:  result = operand_i ^ simm;
      ec_pkg::ALU_SHL:  result = operand_i << shamt;
      ec_pkg::ALU_SHR:  result = operand_i >> shamt;
      ec_pkg::ALU_SRA:  result = ec_pkg::data_t'($signed(operand_i) >>> shamt);
      ec_pkg::ALU_LDI:  result = simm;
      ec_pkg::ALU_LUI:  result = {imm_i, operand_i[ec_pkg::DATA_W-ec_pkg::IMM_W-1:0]};
      ec_pkg::ALU_SLT:  result = ec_pkg::data_t'(less_signed);
      ec_pkg::ALU_SLTU: result = ec_pkg::data_t'(less_unsigned);
      ec_pkg::ALU_MIN:  result = less_signed ? operand_i : simm;
      ec_pkg::ALU_MAX:  result = less_signed ? simm : operand_i;
      ec_pkg::ALU_BTST: result = ec_pkg::data_t'(operand_i[shamt]);
    endcase
  end

  assign result_o = result;
  assign zero_o   = (result == '0);

`ifndef SYNTHESIS
  // Combinational unit: deferred immediate assertions, checked once the
  // inputs have settled in each time step.
  always_comb begin
    a_flag_results_are_bits :
    assert final (!(func_i inside {ec_pkg::ALU_SLT, ec_pkg::ALU_SLTU, ec_pkg::ALU_BTST})
                  || (result_o[ec_pkg::DATA_W-1:1] == '0))
    else $error("ec_alu: SLT, SLTU or BTST result wider than one bit");
    a_min_max_bounds :
    assert final (!(func_i inside {ec_pkg::ALU_MIN, ec_pkg::ALU_MAX})
                  || (result_o == operand_i) || (result_o == simm))
    else $error("ec_alu: MIN or MAX result is neither operand nor simm");
  end
`endif

endmodule
