// Stimulus for the ec_pipe unit bench: a seeded random source, a program
// generator weighted toward hazards, zero results and IN/OUT addresses, and
// the per-cycle schedule of input samples, fetch stops, loads and resets.
package ec_pipe_gen_pkg;

  // xorshift64*: the bench's only source of randomness, so that a seed
  // reproduces a run whatever the simulator's own generator does.
  class ec_pipe_rng;
    local logic [63:0] state;

    function new(int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h5DEE_CE66, seed};
      if (state == 64'h0) state = 64'h1;
      repeat (8) void'(next32());
    endfunction

    function logic [31:0] next32();
      logic [63:0] product;
      state   = state ^ (state >> 12);
      state   = state ^ (state << 25);
      state   = state ^ (state >> 27);
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    // Uniform in [0, bound); bound must be non-zero.
    function int unsigned below(int unsigned bound);
      return next32() % bound;
    endfunction

    function int unsigned between(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned per_mille);
      return below(1000) < per_mille;
    endfunction
  endclass

  // Random programs for one 64-word bank. Straight-line neighbours are the
  // dynamic neighbours when no branch is taken, so reading the register
  // written one to three words earlier gives bypass hazards at that distance.
  class ec_pipe_prog_gen;
    ec_pipe_rng rng;
    ec_pkg::instr_t words[ec_pkg::PROG_DEPTH];
    // An IN address written by a recent word, to be read back shortly after.
    local ec_pkg::addr_t in_echo_addr;
    local int unsigned in_echo_distance;

    function new(ec_pipe_rng rng_in);
      rng = rng_in;
      in_echo_distance = 0;
      in_echo_addr = '0;
      foreach (words[addr]) words[addr] = '0;
    endfunction

    static function ec_pkg::instr_t encode(ec_pkg::pc_t target, ec_pkg::alu_func_e func,
                                           ec_pkg::addr_t wa, ec_pkg::addr_t ra, ec_pkg::imm_t imm);
      ec_pkg::instr_fields_t fields;
      fields.target = target;
      fields.func = func;
      fields.wa = wa;
      fields.ra = ra;
      fields.imm = imm;
      return ec_pkg::instr_t'(fields);
    endfunction

    function ec_pkg::alu_func_e random_func();
      return ec_pkg::alu_func_e'(ec_pkg::FUNC_W'(rng.below(2 ** ec_pkg::FUNC_W)));
    endfunction

    function ec_pkg::addr_t in_addr(int unsigned port);
      return ec_pkg::ADDR_IN_BASE + ec_pkg::addr_t'(port);
    endfunction

    function ec_pkg::addr_t out_addr(int unsigned port);
      return ec_pkg::ADDR_OUT_BASE + ec_pkg::addr_t'(port);
    endfunction

    function ec_pkg::imm_t pick_imm();
      case (rng.below(
          12
      ))
        0: return 12'h000;
        1: return 12'h001;
        2: return 12'hFFF;
        3: return 12'h800;
        4: return 12'h7FF;
        5, 6, 7: return ec_pkg::imm_t'(rng.below(16));
        default: return ec_pkg::imm_t'(rng.next32());
      endcase
    endfunction

    function ec_pkg::addr_t pick_wa();
      int unsigned sel;
      sel = rng.below(100);
      // A small set of registers makes hazards common by themselves.
      if (sel < 40) return ec_pkg::addr_t'(rng.below(4));
      if (sel < 65) return ec_pkg::addr_t'(rng.below(ec_pkg::NREGS));
      if (sel < 87) return out_addr(rng.below(ec_pkg::NOUT));
      return in_addr(rng.below(ec_pkg::NIN));
    endfunction

    function ec_pkg::addr_t pick_ra();
      int unsigned sel;
      sel = rng.below(100);
      if (sel < 35) return ec_pkg::addr_t'(rng.below(4));
      if (sel < 55) return ec_pkg::addr_t'(rng.below(ec_pkg::NREGS));
      if (sel < 78) return in_addr(rng.below(ec_pkg::NIN));
      return out_addr(rng.below(ec_pkg::NOUT));
    endfunction

    function ec_pkg::pc_t pick_target(ec_pkg::pc_t pc, bit always_taken);
      int unsigned sel;
      sel = rng.below(100);
      // An always-taken branch to itself never leaves; keep that rare.
      if (always_taken && sel < 7) sel = rng.chance(150) ? 0 : 7 + rng.below(93);
      if (sel < 7) return pc;
      if (sel < 24) return pc + ec_pkg::pc_t'(1);
      if (sel < 46) return pc + ec_pkg::pc_t'(rng.between(2, 5));
      if (sel < 56) return pc - ec_pkg::pc_t'(rng.between(1, 4));
      return ec_pkg::pc_t'(rng.below(ec_pkg::PROG_DEPTH));
    endfunction

    function ec_pkg::instr_fields_t word_at(int addr);
      return ec_pkg::decode(words[(addr+ec_pkg::PROG_DEPTH)%ec_pkg::PROG_DEPTH]);
    endfunction

    // One word whose result is often or always zero.
    function ec_pkg::instr_t zero_word(ec_pkg::pc_t pc);
      ec_pkg::instr_fields_t previous;
      ec_pkg::alu_func_e func;
      ec_pkg::addr_t ra;
      ec_pkg::imm_t imm;
      bit always_taken;
      int unsigned kind;
      previous = word_at(int'(pc) - 1);
      ra = pick_ra();
      imm = pick_imm();
      always_taken = 1'b0;
      kind = rng.below(9);
      case (kind)
        0: begin
          func = ec_pkg::ALU_AND;
          imm = 12'h000;
          always_taken = 1'b1;
        end
        1: begin
          func = ec_pkg::ALU_LDI;
          imm = 12'h000;
          always_taken = 1'b1;
        end
        2: func = ec_pkg::ALU_BTST;
        3: begin
          func = ec_pkg::ALU_SLT;
          imm  = ec_pkg::imm_t'(rng.below(4));
        end
        4: begin
          func = ec_pkg::ALU_SLTU;
          imm = 12'h000;
          always_taken = 1'b1;
        end
        5, 6: begin
          // SUB or XOR of the value the previous word loaded: zero when the
          // previous word ran just before, a distance-one hazard as well.
          if (previous.func == ec_pkg::ALU_LDI && ec_pkg::is_writable(previous.wa)) begin
            func = rng.chance(500) ? ec_pkg::ALU_SUB : ec_pkg::ALU_XOR;
            ra   = previous.wa;
            imm  = previous.imm;
          end else begin
            func = ec_pkg::ALU_SUB;
            ra   = ec_pkg::addr_t'(rng.below(ec_pkg::NREGS));
            imm  = 12'h000;
          end
        end
        7: begin
          func = ec_pkg::ALU_SHR;
          imm  = ec_pkg::imm_t'(rng.between(12, 15));
        end
        default: begin
          func = ec_pkg::ALU_SUB;
          imm  = ec_pkg::imm_t'(rng.below(3));
        end
      endcase
      return encode(pick_target(pc, always_taken), func, pick_wa(), ra, imm);
    endfunction

    function ec_pkg::instr_t make_word(ec_pkg::pc_t pc);
      ec_pkg::instr_fields_t source;
      int unsigned distance;
      int unsigned sel;
      ec_pkg::addr_t wa;
      ec_pkg::addr_t ra;
      // An IN address written shortly before is read back: the discarded
      // write must not forward.
      if (in_echo_distance == 1) begin
        in_echo_distance = 0;
        return encode(pick_target(pc, 1'b0), random_func(), pick_wa(), in_echo_addr, pick_imm());
      end
      if (in_echo_distance > 1) in_echo_distance--;
      sel = rng.below(100);
      if (sel < 30) begin
        // Read the register written 1, 2 or 3 words earlier.
        distance = rng.chance(450) ? 1 : (rng.chance(550) ? 2 : 3);
        source = word_at(int'(pc) - int'(distance));
        wa = rng.chance(300) ? source.wa : pick_wa();
        return encode(pick_target(pc, 1'b0), random_func(), wa, source.wa, pick_imm());
      end
      if (sel < 52) return zero_word(pc);
      if (sel < 62) begin
        ra = in_addr(rng.below(ec_pkg::NIN));
        return encode(pick_target(pc, 1'b0), random_func(), pick_wa(), ra, pick_imm());
      end
      if (sel < 69) begin
        wa = in_addr(rng.below(ec_pkg::NIN));
        if (in_echo_distance == 0) begin
          in_echo_addr = wa;
          in_echo_distance = rng.between(1, 3);
        end
        return encode(pick_target(pc, 1'b0), random_func(), wa, pick_ra(), pick_imm());
      end
      if (sel < 79) begin
        wa = rng.chance(600) ? out_addr(rng.below(ec_pkg::NOUT)) : pick_wa();
        ra = rng.chance(600) ? out_addr(rng.below(ec_pkg::NOUT)) : pick_ra();
        return encode(pick_target(pc, 1'b0), random_func(), wa, ra, pick_imm());
      end
      // Any word at all: every field random.
      return ec_pkg::instr_t'(rng.next32());
    endfunction

    function void generate_bank();
      in_echo_distance = 0;
      for (int addr = 0; addr < ec_pkg::PROG_DEPTH; addr++) begin
        words[addr] = make_word(ec_pkg::pc_t'(addr));
      end
    endfunction
  endclass

  // Inputs of ec_pipe for one cycle, and the bench's own actions in it.
  typedef struct {
    bit              reset_active;  // rst_ni low during this cycle
    bit              fetch_stop;
    bit              load;
    ec_pkg::pc_t     load_pc;
    bit              load_bank;
    bit              clear;
    ec_pkg::in_vec_t in_sample;
    bit              rewrite;       // regenerate the inactive bank before this cycle's edge
  } cycle_stim_t;

  // Fetch-stop, load and reset schedule. Loads come only after at least
  // MIN_STOP_BEFORE_LOAD stopped cycles and in a stopped cycle: the pipe is
  // then empty, as the specification requires of a load.
  class ec_pipe_stim;
    localparam int unsigned MIN_STOP_BEFORE_LOAD = 4;
    localparam int unsigned RESET_HOLD_MAX = 3;
    localparam int unsigned FIRST_LOAD_MAX_WAIT = 12;

    ec_pipe_rng rng;
    // Knobs, per mille per cycle.
    int unsigned stop_rate;
    int unsigned load_rate;
    int unsigned rewrite_rate;
    int unsigned long_stop_share;  // share of stop episodes that are long
    // Mid-run resets.
    int unsigned reset_cycles[$];

    local bit halted;  // after reset, until the first load
    local int unsigned reset_left;
    local int unsigned stopped_run;  // consecutive stopped cycles before this one
    local int unsigned stop_left;
    local bit load_pending;
    local int unsigned load_after;  // stopped cycles wanted before the load
    local int unsigned post_load_stop;
    local bit next_load_bank;

    function new(ec_pipe_rng rng_in);
      rng = rng_in;
      stop_rate = 60;
      load_rate = 3;
      rewrite_rate = 4;
      long_stop_share = 150;
      halted = 1'b1;
      reset_left = 0;
      stopped_run = 0;
      stop_left = 0;
      load_pending = 1'b0;
      load_after = MIN_STOP_BEFORE_LOAD;
      post_load_stop = 0;
      next_load_bank = 1'b0;
    endfunction

    function ec_pkg::data_t pick_sample();
      case (rng.below(
          20
      ))
        0, 1, 2: return 16'h0000;
        3: return 16'h0001;
        4: return 16'hFFFF;
        5: return 16'h8000;
        6, 7, 8, 9: return ec_pkg::data_t'(rng.below(16));
        default: return ec_pkg::data_t'(rng.next32());
      endcase
    endfunction

    // Starts an asynchronous reset in this cycle, held 1 to 3 cycles.
    function void start_reset();
      reset_left = rng.between(1, RESET_HOLD_MAX);
    endfunction

    function void plan_load(bit active_bank, bit started);
      load_pending = 1'b1;
      load_after = MIN_STOP_BEFORE_LOAD + (rng.chance(500) ? 0 : rng.below(4));
      // Another bank (regenerated first) or a re-entry into the active one.
      next_load_bank = started ? (rng.chance(550) ? !active_bank : active_bank) : rng.below(2) != 0;
    endfunction

    // active_bank: the bank the engine runs from; started: loaded since reset.
    function cycle_stim_t next(int unsigned cycle, bit active_bank, bit started);
      cycle_stim_t stim;
      stim.reset_active = 1'b0;
      stim.fetch_stop = 1'b1;
      stim.load = 1'b0;
      stim.load_pc = '0;
      stim.load_bank = 1'b0;
      stim.clear = 1'b0;
      stim.rewrite = 1'b0;
      for (int port = 0; port < ec_pkg::NIN; port++) stim.in_sample[port] = pick_sample();
      if (reset_left == 0 && reset_cycles.size() != 0 && reset_cycles[0] == cycle) begin
        void'(reset_cycles.pop_front());
        start_reset();
      end
      if (reset_left != 0) begin
        reset_left--;
        stim.reset_active = 1'b1;
        halted = 1'b1;
        load_pending = 1'b0;
        stop_left = 0;
        post_load_stop = 0;
        stopped_run = 0;
        return stim;
      end
      if (halted && !load_pending) begin
        // First load after reset, after a few stopped cycles; both banks
        // may be rewritten before it.
        plan_load(active_bank, 1'b0);
        load_after   = MIN_STOP_BEFORE_LOAD + rng.below(FIRST_LOAD_MAX_WAIT);
        stim.rewrite = 1'b1;
      end
      if (!halted && !load_pending && rng.chance(load_rate)) begin
        plan_load(active_bank, started);
        stim.rewrite = next_load_bank != active_bank && rng.chance(750);
      end
      if (load_pending) begin
        stim.fetch_stop = 1'b1;
        if (stopped_run >= load_after) begin
          stim.load = 1'b1;
          stim.load_bank = next_load_bank;
          stim.load_pc = rng.chance(200) ? '0 : ec_pkg::pc_t'(rng.below(ec_pkg::PROG_DEPTH));
          stim.clear = rng.chance(500);
          load_pending = 1'b0;
          halted = 1'b0;
          stop_left = 0;
          post_load_stop = rng.chance(600) ? 0 : rng.between(1, 3);
        end
      end else if (post_load_stop != 0) begin
        post_load_stop--;
        stim.fetch_stop = 1'b1;
      end else if (stop_left != 0) begin
        stop_left--;
        stim.fetch_stop = 1'b1;
      end else if (rng.chance(stop_rate)) begin
        // Single cycle, burst or long stop; this cycle is its first.
        if (rng.chance(long_stop_share)) stop_left = rng.between(4, 23);
        else if (rng.chance(500)) stop_left = 0;
        else stop_left = rng.between(1, 3);
        stim.fetch_stop = 1'b1;
      end else begin
        stim.fetch_stop = 1'b0;
      end
      if (!stim.rewrite && !stim.load && !load_pending && rng.chance(rewrite_rate))
        stim.rewrite = 1'b1;
      stopped_run = stim.fetch_stop ? stopped_run + 1 : 0;
      return stim;
    endfunction

    function bit pending_bank();
      return next_load_bank;
    endfunction

    function bit is_load_pending();
      return load_pending;
    endfunction
  endclass

endpackage
