// Reference models for the ec_shadow unit bench, written from the
// specification: the unpipelined machine (ALU, address map, next PC) and a
// program generator weighted toward branches, IN and OUT addresses.
package ec_shadow_tb_pkg;

  localparam int unsigned NUM_RF = 24;  // R0-R15 at 0-15, OUT0-OUT7 at 16-23
  localparam int unsigned NUM_WORDS = 64;

  typedef enum int unsigned {
    INJ_WA    = 0,
    INJ_WD    = 1,
    INJ_DROP  = 2,
    INJ_EXTRA = 3,
    INJ_PC    = 4,
    INJ_ZERO  = 5,
    INJ_BR    = 6
  } inject_kind_e;
  localparam int unsigned NUM_KINDS = 7;

  function automatic string kind_name(int unsigned kind);
    case (kind)
      INJ_WA: return "write-address";
      INJ_WD: return "write-data";
      INJ_DROP: return "dropped-retirement";
      INJ_EXTRA: return "extra-retirement";
      INJ_ZERO: return "zero-flag";
      INJ_PC: return "vpc-corruption";
      INJ_BR: return "br-taken-flag";
      default: return "unknown";
    endcase
  endfunction

  // Address map: 0-15 general, 16-23 input ports, 24-31 output ports.
  function automatic bit addr_is_in(bit [4:0] addr);
    return addr >= 5'd16 && addr <= 5'd23;
  endfunction

  function automatic bit addr_is_out(bit [4:0] addr);
    return addr >= 5'd24;
  endfunction

  // The zero flag a correct slot carries: its result is zero, so it branches.
  function automatic bit spec_zero(bit [15:0] result);
    return result == 16'd0;
  endfunction

  function automatic int unsigned file_index(bit [4:0] addr);
    return addr_is_out(addr) ? 16 + int'(addr[2:0]) : int'(addr);
  endfunction

  // The sixteen ALU functions of the instruction set table.
  function automatic bit [15:0] spec_alu(bit [3:0] func, bit [15:0] operand, bit [11:0] imm);
    bit [15:0] simm;
    bit [ 3:0] shift;
    simm  = {{4{imm[11]}}, imm};
    shift = imm[3:0];
    case (func)
      4'd0: return operand + simm;
      4'd1: return operand - simm;
      4'd2: return simm - operand;
      4'd3: return operand & simm;
      4'd4: return operand | simm;
      4'd5: return operand ^ simm;
      4'd6: return operand << shift;
      4'd7: return operand >> shift;
      4'd8: return 16'($signed(operand) >>> shift);
      4'd9: return simm;
      4'd10: return {imm, operand[3:0]};
      4'd11: return {15'd0, $signed(operand) < $signed(simm)};
      4'd12: return {15'd0, operand < simm};
      4'd13: return ($signed(operand) < $signed(simm)) ? operand : simm;
      4'd14: return ($signed(operand) > $signed(simm)) ? operand : simm;
      default: return {15'd0, operand[shift]};
    endcase
  endfunction

  // Architectural state of one unpipelined machine: PC, bank, register file.
  class spec_machine;
    bit [5:0] pc;
    bit bank;
    bit pc_known;  // false from reset until the first load
    bit [15:0] regs[NUM_RF];
    bit [15:0] safe_out[8];

    function new(bit [15:0] safe_values[8]);
      safe_out = safe_values;
      pc_known = 1'b0;
      clear_file();
    endfunction

    function void clear_file();
      for (int i = 0; i < 16; i++) regs[i] = 16'd0;
      for (int k = 0; k < 8; k++) regs[16+k] = safe_out[k];
    endfunction

    function void reset();
      clear_file();
      pc_known = 1'b0;
    endfunction

    // One instruction: operand, result, write address and next PC, without
    // changing state. An IN read takes the slot's in-operand.
    function void execute(input bit [31:0] word, input bit [15:0] in_operand, output bit [4:0] wa,
                          output bit [15:0] result, output bit [5:0] next_pc);
      bit [ 5:0] target;
      bit [ 3:0] func;
      bit [ 4:0] ra;
      bit [11:0] imm;
      bit [15:0] operand;
      target = word[31:26];
      func = word[25:22];
      wa = word[21:17];
      ra = word[16:12];
      imm = word[11:0];
      operand = addr_is_in(ra) ? in_operand : regs[file_index(ra)];
      result = spec_alu(func, operand, imm);
      next_pc = spec_zero(result) ? target : pc + 6'd1;
    endfunction

    function void commit(bit [4:0] wa, bit [15:0] result, bit [5:0] next_pc);
      if (!addr_is_in(wa)) regs[file_index(wa)] = result;
      pc = next_pc;
    endfunction

    function void load(bit [5:0] load_pc, bit load_bank, bit do_clear);
      pc = load_pc;
      bank = load_bank;
      pc_known = 1'b1;
      if (do_clear) clear_file();
    endfunction

    function bit same_as(spec_machine other);
      if (pc_known != other.pc_known) return 1'b0;
      if (pc_known && (pc != other.pc || bank != other.bank)) return 1'b0;
      for (int i = 0; i < NUM_RF; i++) if (regs[i] != other.regs[i]) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // Random instruction words: all sixteen functions, immediates that often
  // give zero (dense branching), targets to self, to pc + 1 and anywhere.
  class program_gen;
    function bit [4:0] pick_addr(int unsigned pct_r, int unsigned pct_in);
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < pct_r) return 5'($urandom_range(15));
      if (roll < pct_r + pct_in) return 5'(16 + $urandom_range(7));
      return 5'(24 + $urandom_range(7));
    endfunction

    function bit [11:0] pick_imm();
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 30) return 12'd0;
      if (roll < 45) return 12'($urandom_range(1, 3));
      if (roll < 55) return 12'hFFF;
      if (roll < 62) return 12'h800;
      if (roll < 68) return 12'h7FF;
      if (roll < 75) return 12'($urandom_range(15));
      return 12'($urandom);
    endfunction

    function bit [31:0] word(bit [5:0] at_pc);
      bit [5:0] target;
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < 5) target = at_pc;
      else if (roll < 15) target = at_pc + 6'd1;
      else target = 6'($urandom);
      return {target, 4'($urandom), pick_addr(50, 18), pick_addr(45, 30), pick_imm()};
    endfunction
  endclass

endpackage
