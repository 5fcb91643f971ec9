// Specification machine of echo-check (sy-S) for the proof harness and the
// concurrent assertions: the ALU table, the operand select, the IN/OUT
// address map, the register file update and the restated virtual PC, written
// from the instruction set tables and independent of the design's own logic.
package ec_spec_pkg;

  // What one instruction does in the specification machine.
  typedef struct packed {
    ec_pkg::addr_t wa;
    ec_pkg::data_t wd;
    logic          zero;
    ec_pkg::pc_t   target;
  } spec_step_t;

  // Instruction word fields, most significant first.
  typedef struct packed {
    ec_pkg::pc_t   target;  // 31:26
    logic [3:0]    func;    // 25:22
    ec_pkg::addr_t wa;      // 21:17
    ec_pkg::addr_t ra;      // 16:12
    ec_pkg::imm_t  imm;     // 11:0
  } spec_fields_t;

  // The read address, bits 16:12, for checks that look only at it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ec_pkg::addr_t spec_read_addr(input ec_pkg::instr_t word);
    return word[16:12];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic spec_fields_t spec_fields(input ec_pkg::instr_t word);
    spec_fields_t fields;
    fields.target = word[31:26];
    fields.func = word[25:22];
    fields.wa = word[21:17];
    fields.ra = spec_read_addr(word);
    fields.imm = word[11:0];
    return fields;
  endfunction

  // Addresses 16-23 are the input ports IN0-IN7.
  function automatic logic spec_is_input(input ec_pkg::addr_t addr);
    return addr inside {[5'd16 : 5'd23]};
  endfunction

  // Port number k of the input address 16 + k.
  function automatic logic [2:0] spec_input_index(input ec_pkg::addr_t addr);
    return 3'(addr - 5'd16);
  endfunction

  // Register file index: R0-R15 (addresses 0-15) at 0-15, OUT0-OUT7
  // (addresses 24-31) at 16-23.
  function automatic ec_pkg::rf_idx_t spec_file_index(input ec_pkg::addr_t addr);
    if (addr >= 5'd24) return ec_pkg::rf_idx_t'(5'd16 + (addr - 5'd24));
    return ec_pkg::rf_idx_t'(addr);
  endfunction

  // The operand of a read: the register file entry, or the input sample the
  // instruction saw for an IN address.
  function automatic ec_pkg::data_t spec_operand(
      input ec_pkg::addr_t ra, input ec_pkg::rf_vec_t regs, input ec_pkg::data_t in_operand);
    return spec_is_input(ra) ? in_operand : regs[spec_file_index(ra)];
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

  // One step on a fetched word, with its operand from the register file or
  // the input sample.
  function automatic spec_step_t spec_execute(
      input ec_pkg::instr_t word, input ec_pkg::rf_vec_t regs, input ec_pkg::data_t in_operand);
    spec_step_t   step;
    spec_fields_t fields;
    fields = spec_fields(word);
    step.wa = fields.wa;
    step.wd = spec_alu(fields.func, spec_operand(fields.ra, regs, in_operand), fields.imm);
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
    if (valid && !spec_is_input(wa)) written[spec_file_index(wa)] = wd;
    return written;
  endfunction

  // The restated virtual PC: the target of a taken branch in BR, else pc
  // minus the valid slots in flight, modulo 64.
  function automatic ec_pkg::pc_t spec_vpc(input logic br_taken, input ec_pkg::pc_t br_target,
                                           input ec_pkg::pc_t pc, input logic p3_valid,
                                           input logic p2_valid, input logic rt_valid);
    ec_pkg::pc_t in_flight;
    in_flight = ec_pkg::pc_t'(p3_valid) + ec_pkg::pc_t'(p2_valid) + ec_pkg::pc_t'(rt_valid);
    return br_taken ? br_target : pc - in_flight;
  endfunction

  // The PC of the next instruction to retire, from the fetch PC of each
  // slot: the target of a taken branch in BR, else the oldest valid slot's,
  // else the fetch PC.
  function automatic ec_pkg::pc_t spec_next_retire_pc(
      input logic br_taken, input ec_pkg::pc_t br_target, input ec_pkg::pc_t pc,
      input logic p3_valid, input ec_pkg::pc_t p3_pc, input logic p2_valid,
      input ec_pkg::pc_t p2_pc, input logic rt_valid, input ec_pkg::pc_t rt_pc);
    if (br_taken) return br_target;
    if (rt_valid) return rt_pc;
    if (p2_valid) return p2_pc;
    if (p3_valid) return p3_pc;
    return pc;
  endfunction

endpackage
