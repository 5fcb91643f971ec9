// Reference model of the ALU table, written in integer arithmetic so that it
// shares no operator choice (signed casts, >>>) with a bit-level design.
package ec_alu_model_pkg;

  localparam int WORD = 65536;
  localparam int HALF = 32768;

  function automatic int to_signed16(int unsigned value);
    return (value >= HALF) ? int'(value) - WORD : int'(value);
  endfunction

  function automatic int unsigned wrap16(int value);
    int reduced;
    reduced = value % WORD;
    if (reduced < 0) reduced += WORD;
    return int'(reduced);
  endfunction

  function automatic int pow2(int exponent);
    return 1 << exponent;
  endfunction

  // Floor division by a power of two, for the arithmetic shift.
  function automatic int floor_div(int numerator, int divisor);
    if (numerator >= 0) return numerator / divisor;
    return -((-numerator + divisor - 1) / divisor);
  endfunction

  function automatic logic [15:0] alu_model(int func, logic [15:0] operand, logic [11:0] imm);
    int unsigned op_u;
    int op_s;
    int imm_u;
    int simm_s;
    int unsigned simm_u;
    int shamt;
    int result;
    op_u   = int'(operand);
    op_s   = to_signed16(op_u);
    imm_u  = int'(imm);
    simm_s = (imm_u >= 2048) ? imm_u - 4096 : imm_u;
    simm_u = wrap16(simm_s);
    shamt  = imm_u % 16;
    case (func)
      0: result = op_s + simm_s;
      1: result = op_s - simm_s;
      2: result = simm_s - op_s;
      3: result = int'(op_u & simm_u);
      4: result = int'(op_u | simm_u);
      5: result = int'(op_u ^ simm_u);
      6: result = int'(op_u) * pow2(shamt);
      7: result = int'(op_u) / pow2(shamt);
      8: result = floor_div(op_s, pow2(shamt));
      9: result = simm_s;
      10: result = imm_u * 16 + int'(op_u % 16);
      11: result = (op_s < simm_s) ? 1 : 0;
      12: result = (op_u < simm_u) ? 1 : 0;
      13: result = (op_s < simm_s) ? op_s : simm_s;
      14: result = (op_s > simm_s) ? op_s : simm_s;
      15: result = (int'(op_u) / pow2(shamt)) % 2;
      default: result = 0;
    endcase
    return 16'(wrap16(result));
  endfunction

endpackage
