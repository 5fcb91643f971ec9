// echo-check shared definitions: widths, address map, instruction fields,
// ALU codes, request and response structs and the configuration struct.
package ec_pkg;

  // ---------------------------------------------------------------------------
  // Widths and sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PC_W = 6;
  localparam int unsigned DATA_W = 16;
  localparam int unsigned NREGS = 16;
  localparam int unsigned NIN = 8;
  localparam int unsigned NOUT = 8;
  localparam int unsigned ADDR_W = 5;
  localparam int unsigned INSTR_W = 32;
  localparam int unsigned FUNC_W = 4;
  localparam int unsigned IMM_W = 12;
  localparam int unsigned SHAMT_W = 4;
  localparam int unsigned NBANKS = 2;
  localparam int unsigned PROG_DEPTH = 2 ** PC_W;
  localparam int unsigned IN_IDX_W = $clog2(NIN);
  localparam int unsigned OUT_IDX_W = $clog2(NOUT);

  // Register file of each machine: R0-R15 at index 0-15, OUT0-OUT7 at 16-23.
  localparam int unsigned RF_DEPTH = NREGS + NOUT;
  localparam int unsigned RF_IDX_W = $clog2(RF_DEPTH);

  // ---------------------------------------------------------------------------
  // Address map of the 5-bit register address space
  // ---------------------------------------------------------------------------
  localparam logic [ADDR_W-1:0] ADDR_R_BASE = 5'd0;
  localparam logic [ADDR_W-1:0] ADDR_IN_BASE = 5'd16;
  localparam logic [ADDR_W-1:0] ADDR_OUT_BASE = 5'd24;

  // ---------------------------------------------------------------------------
  // Timing figures of the machine (cycles)
  // ---------------------------------------------------------------------------
  // EX to RT: an instruction fetched in cycle s retires in cycle s + 3.
  localparam int unsigned FILL_LATENCY = 3;
  // Stutters of a taken branch: the four younger slots are squashed.
  localparam int unsigned BRANCH_PENALTY = 4;
  // Switch: four drain cycles, one load cycle, acknowledge in cycle 6.
  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned SWITCH_ACK_LATENCY = 6;

  // ---------------------------------------------------------------------------
  // Basic types
  // ---------------------------------------------------------------------------
  typedef logic [PC_W-1:0] pc_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [INSTR_W-1:0] instr_t;
  typedef logic [IMM_W-1:0] imm_t;
  typedef logic [RF_IDX_W-1:0] rf_idx_t;
  typedef logic [NIN-1:0][DATA_W-1:0] in_vec_t;
  typedef logic [NOUT-1:0][DATA_W-1:0] out_vec_t;
  typedef logic [RF_DEPTH-1:0][DATA_W-1:0] rf_vec_t;

  // ---------------------------------------------------------------------------
  // ALU function codes (instruction bits 25:22)
  // ---------------------------------------------------------------------------
  typedef enum logic [FUNC_W-1:0] {
    ALU_ADD  = 4'd0,
    ALU_SUB  = 4'd1,
    ALU_RSUB = 4'd2,
    ALU_AND  = 4'd3,
    ALU_OR   = 4'd4,
    ALU_XOR  = 4'd5,
    ALU_SHL  = 4'd6,
    ALU_SHR  = 4'd7,
    ALU_SRA  = 4'd8,
    ALU_LDI  = 4'd9,
    ALU_LUI  = 4'd10,
    ALU_SLT  = 4'd11,
    ALU_SLTU = 4'd12,
    ALU_MIN  = 4'd13,
    ALU_MAX  = 4'd14,
    ALU_BTST = 4'd15
  } alu_func_e;

  // ---------------------------------------------------------------------------
  // Instruction word: overlays the 32-bit store word exactly
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pc_t       target;  // 31:26 branch target PC
    alu_func_e func;    // 25:22 ALU function
    addr_t     wa;      // 21:17 write address
    addr_t     ra;      // 16:12 read address
    imm_t      imm;     // 11:0  immediate
  } instr_fields_t;

  // ---------------------------------------------------------------------------
  // Requests at the pins (defaults of the top level's type parameters)
  // ---------------------------------------------------------------------------
  // Program store write: one word into one bank.
  typedef struct packed {
    logic   valid;
    logic   bank;
    pc_t    addr;
    instr_t data;
  } prog_req_t;

  // Run-time switch request: four-phase handshake against cfg_ack_o.
  typedef struct packed {
    logic valid;
    logic bank;
    pc_t  entry_pc;
    logic clear;
  } cfg_req_t;

  // Mismatch and fault causes; one bit each, several may be set together.
  typedef struct packed {
    logic switch_mismatch;  // the two switch controller copies differ
    logic pc_mismatch;      // checker PC differs from the virtual PC
    logic wd_mismatch;      // retired write data or its zero flag differs
    logic wa_mismatch;      // retired write address differs
  } fault_cause_t;

  // ---------------------------------------------------------------------------
  // The configuration struct (the one top-level parameter besides types)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    out_vec_t safe_out;  // value of out_o[k] at reset, fault and clear
  } ec_cfg_t;

  localparam ec_cfg_t EC_CFG_DEFAULT = '{safe_out: '0};

  // ---------------------------------------------------------------------------
  // Internal interfaces
  // ---------------------------------------------------------------------------
  // The retire slot as the pipeline presents it to the checker.
  typedef struct packed {
    logic  valid;       // RT holds a valid slot and BR does not squash it
    addr_t wa;          // write address of the slot
    data_t wd;          // write data (the ALU result) of the slot
    logic  zero;        // the zero flag the slot carried, which BR acts on
    data_t in_operand;  // input sample value the slot read in EX
  } retire_t;

  // One in-flight slot of the pipeline (P3, P2, RT). Control fields are
  // zero in a bubble or squashed slot; data fields are then don't-care.
  typedef struct packed {
    logic  valid;
    addr_t wa;
    data_t wd;
    logic  zero;
    pc_t   target;
    data_t in_operand;
  } pipe_slot_t;

  // Switch controller state; the two copies are compared as a whole.
  // Drain cycles counted from 0 to DRAIN_CYCLES - 1.
  typedef logic [$clog2(DRAIN_CYCLES)-1:0] drain_count_t;

  typedef enum logic [1:0] {
    SW_IDLE  = 2'd0,
    SW_DRAIN = 2'd1,
    SW_LOAD  = 2'd2,
    SW_ACK   = 2'd3
  } switch_state_e;

  typedef struct packed {
    switch_state_e state;
    drain_count_t  drain_count;  // drain cycle 1-4 counted 0-3
    logic          bank;         // captured bank
    pc_t           entry_pc;     // captured entry PC
    logic          clear;        // captured clear flag
    logic          released;     // valid sampled low since capture
    logic          started;      // a switch has loaded since reset
  } switch_status_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic instr_fields_t decode(instr_t word);
    return instr_fields_t'(word);
  endfunction

  function automatic logic is_in_addr(addr_t addr);
    return addr[ADDR_W-1:ADDR_W-2] == ADDR_IN_BASE[ADDR_W-1:ADDR_W-2];
  endfunction

  function automatic logic is_out_addr(addr_t addr);
    return addr[ADDR_W-1:ADDR_W-2] == ADDR_OUT_BASE[ADDR_W-1:ADDR_W-2];
  endfunction

  // R and OUT addresses hold state; a write to an IN address is discarded.
  function automatic logic is_writable(addr_t addr);
    return !is_in_addr(addr);
  endfunction

  // Register file index of an R or OUT address (meaningless for IN).
  function automatic rf_idx_t rf_index(addr_t addr);
    return addr[ADDR_W-1] ? rf_idx_t'(NREGS) + rf_idx_t'(addr[OUT_IDX_W-1:0]) : rf_idx_t'(addr);
  endfunction

  function automatic logic [IN_IDX_W-1:0] in_index(addr_t addr);
    return addr[IN_IDX_W-1:0];
  endfunction

  function automatic logic [OUT_IDX_W-1:0] out_index(addr_t addr);
    return addr[OUT_IDX_W-1:0];
  endfunction

  function automatic data_t sign_extend_imm(imm_t imm);
    return data_t'({{(DATA_W - IMM_W) {imm[IMM_W-1]}}, imm});
  endfunction

  // Reset and clear values of a register file: R to 0, OUT k to SAFE_OUT[k].
  function automatic rf_vec_t rf_reset_values(ec_cfg_t cfg);
    rf_vec_t values;
    values = '0;
    for (int unsigned k = 0; k < NOUT; k++) begin
      values[NREGS+k] = cfg.safe_out[k];
    end
    return values;
  endfunction

endpackage
