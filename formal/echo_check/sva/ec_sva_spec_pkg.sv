// Specification step of echo-check for the concurrent assertions: the ALU
// table, the operand select and the IN/OUT address map, written from the
// instruction set tables and independent of the design's own ALU.
package ec_sva_spec_pkg;

  // What one instruction does in the specification machine (sy-S).
  typedef struct packed {
    ec_pkg::addr_t wa;
    ec_pkg::data_t wd;
    logic          zero;
    ec_pkg::pc_t   target;
  } spec_step_t;

  // Addresses 16-23 are the input ports IN0-IN7.
  function automatic logic spec_reads_input(input ec_pkg::addr_t addr);
    return addr inside {[5'd16 : 5'd23]};
  endfunction

  // Register file index: R0-R15 (addresses 0-15) at 0-15, OUT0-OUT7
  // (addresses 24-31) at 16-23.
  function automatic ec_pkg::rf_idx_t spec_file_index(input ec_pkg::addr_t addr);
    if (addr >= 5'd24) return ec_pkg::rf_idx_t'(5'd16 + (addr - 5'd24));
    return ec_pkg::rf_idx_t'(addr);
  endfunction

  // Instruction word fields, most significant first.
  typedef struct packed {
    ec_pkg::pc_t   target;  // 31:26
    logic [3:0]    func;    // 25:22
    ec_pkg::addr_t wa;      // 21:17
    ec_pkg::addr_t ra;      // 16:12
    ec_pkg::imm_t  imm;     // 11:0
  } spec_fields_t;

  // Position of the read address, for checks that look only at it.
  localparam int unsigned SPEC_RA_LSB = 12;
  localparam int unsigned SPEC_RA_W = 5;

  function automatic spec_fields_t spec_fields(input ec_pkg::instr_t word);
    spec_fields_t fields;
    fields.target = word[31:26];
    fields.func = word[25:22];
    fields.wa = word[21:17];
    fields.ra = word[SPEC_RA_LSB+:SPEC_RA_W];
    fields.imm = word[11:0];
    return fields;
  endfunction

  // The sixteen ALU functions; simm is the immediate sign-extended to 16 bits
  // and the shift amount is imm[3:0].
  function automatic ec_pkg::data_t spec_alu(input logic [3:0] func, input ec_pkg::data_t operand,
                                             input ec_pkg::imm_t imm);
    logic signed   [15:0] simm_signed;
    logic signed   [15:0] operand_signed;
    logic          [15:0] simm;
    logic          [ 3:0] shift;
    ec_pkg::data_t        result;
    simm_signed = 16'(signed'(imm));
    simm = unsigned'(simm_signed);
    operand_signed = signed'(operand);
    shift = imm[3:0];
    case (func)
      4'd0: result = operand + simm;
      4'd1: result = operand - simm;
      4'd2: result = simm - operand;
      4'd3: result = operand & simm;
      4'd4: result = operand | simm;
      4'd5: result = operand ^ simm;
      4'd6: result = operand << shift;
      4'd7: result = operand >> shift;
      4'd8: result = unsigned'(operand_signed >>> shift);
      4'd9: result = simm;
      4'd10: result = {imm, operand[3:0]};
      4'd11: result = 16'(operand_signed < simm_signed);
      4'd12: result = 16'(operand < simm);
      4'd13: result = (operand_signed < simm_signed) ? operand : simm;
      4'd14: result = (operand_signed > simm_signed) ? operand : simm;
      default: result = 16'(operand[shift]);
    endcase
    return result;
  endfunction

  // One step on a fetched word: the operand is the register file entry, or
  // the input sample the instruction saw for an IN address.
  function automatic spec_step_t spec_execute(
      input ec_pkg::instr_t word, input ec_pkg::rf_vec_t regs, input ec_pkg::data_t in_operand);
    spec_step_t    step;
    spec_fields_t  fields;
    ec_pkg::data_t operand;
    fields = spec_fields(word);
    operand = spec_reads_input(fields.ra) ? in_operand : regs[spec_file_index(fields.ra)];
    step.wa = fields.wa;
    step.wd = spec_alu(fields.func, operand, fields.imm);
    step.zero = step.wd == 16'd0;
    step.target = fields.target;
    return step;
  endfunction

  // The register file after a slot's write: a write to an IN address is
  // discarded, and an empty slot writes nothing.
  function automatic ec_pkg::rf_vec_t spec_write(input ec_pkg::rf_vec_t regs, input logic valid,
                                                 input ec_pkg::addr_t wa, input ec_pkg::data_t wd);
    ec_pkg::rf_vec_t written;
    written = regs;
    if (valid && !spec_reads_input(wa)) written[spec_file_index(wa)] = wd;
    return written;
  endfunction

endpackage
