// Top-level bench of echo-check: knobs, random number source, program
// generator, reference model of the unpipelined machine with its cycle
// timing, switch and store guard, driver, monitors, scoreboard with the two
// target meters, cover counters and covergroups, and the random test.
package ec_top_pkg;

  typedef ec_pkg::data_t data_t;
  typedef ec_pkg::instr_t instr_t;

  localparam int NUM_RF = int'(ec_pkg::RF_DEPTH);  // R0-R15, then OUT0-OUT7
  localparam int PROG_WORDS = int'(ec_pkg::PROG_DEPTH);
  localparam int NREGS = int'(ec_pkg::NREGS);
  localparam int NIN = int'(ec_pkg::NIN);
  localparam int NOUT = int'(ec_pkg::NOUT);
  localparam int IN_BASE = int'(ec_pkg::ADDR_IN_BASE);
  localparam int OUT_BASE = int'(ec_pkg::ADDR_OUT_BASE);
  localparam int FILL_LATENCY = int'(ec_pkg::FILL_LATENCY);
  localparam int BRANCH_PENALTY = int'(ec_pkg::BRANCH_PENALTY);
  localparam int DRAIN_CYCLES = int'(ec_pkg::DRAIN_CYCLES);
  localparam int ACK_LATENCY = int'(ec_pkg::SWITCH_ACK_LATENCY);
  localparam int MAX_ERRORS = 10;

  // Values the covergroups sample (ec_cover): where an operand comes from,
  // and the kind of a dropped write, of a same-cycle access and of a fault.
  localparam int SRC_BYPASS = 0;  // a writer still in flight (P3, P2 or RT)
  localparam int SRC_REGFILE = 1;  // the writer retired early: a squash between
  localparam int SRC_INPUT = 2;  // an IN address: the input sample, never a writer
  localparam int STAGE_INPUT = 0;
  localparam int STAGE_P3 = 1;
  localparam int STAGE_P2 = 2;
  localparam int STAGE_RT = 3;
  localparam int STAGE_REGFILE = 4;
  localparam int SAME_RT_WRITE_R = 0;  // EX reads an R register that RT writes
  localparam int SAME_RT_WRITE_OUT = 1;  // the same for an OUT register
  localparam int SAME_SELF_R = 2;  // one instruction reads and writes an R register
  localparam int SAME_SELF_OUT = 3;  // the same for an OUT register
  localparam int DROP_ACTIVE = 0;  // at the running bank, no switch pending
  localparam int DROP_ACTIVE_PENDING = 1;  // at the running bank while a switch is pending
  localparam int DROP_PENDING = 2;  // at the bank a pending switch will activate
  localparam int DROP_IN_RESET = 3;  // presented while the block is in reset
  localparam int CAUSE_WA = 0;
  localparam int CAUSE_WD = 1;
  localparam int CAUSE_PC = 2;
  localparam int CAUSE_SWITCH = 3;
  localparam int RESET_IDLE_HALTED = 0;  // before the first switch
  localparam int RESET_IDLE_RUNNING = 1;
  localparam int RESET_DRAIN = 2;
  localparam int RESET_LOAD = 3;
  localparam int RESET_ACK = 4;
  // Deliberate upsets that leave a difference in place until the next load,
  // each recovered by one clearing switch.
  localparam int RECOVER_PIPE_BANK = 0;
  localparam int RECOVER_CHECKER_BANK = 1;
  localparam int RECOVER_STARTED_A = 2;
  localparam int RECOVER_STARTED_B = 3;
  localparam int RECOVER_KINDS = 4;
  localparam int WHEN_RUNNING = 0;  // at a random cycle of a running program
  localparam int WHEN_DRAIN = 1;  // in a drain cycle of the clearing switch
  localparam int WHEN_LOAD = 2;  // in the load cycle of a switch, no fault latched
  localparam int WHEN_RECOVERY_LOAD = 3;  // in the load cycle of a clearing switch, fault latched

  // Distinctive safe value on every output port.
  localparam ec_pkg::out_vec_t TB_SAFE_OUT = {
    16'h8001, 16'h7FFF, 16'hBEEF, 16'h1234, 16'hF00D, 16'h0F1E, 16'h3C5A, 16'hA5C3
  };
  localparam ec_pkg::ec_cfg_t TB_CFG = '{safe_out: TB_SAFE_OUT};

  typedef enum int {
    ST_IDLE,
    ST_DRAIN,
    ST_LOAD,
    ST_ACK
  } sw_state_e;

  typedef enum int {
    IN_RANDOM,
    IN_COUNTER
  } in_mode_e;

  // One predicted retirement.
  typedef struct {
    longint cycle;        // RT cycle
    longint fetch_cycle;
    int     pc;
    bit     bank;
    instr_t word;
    int     wa;
    int     ra;
    data_t  wd;
    bit     reads_in;
    data_t  in_operand;
    bit     taken;
    int     next_pc;
  } retire_rec_t;

  // One observed retirement, kept for directed checks.
  typedef struct {
    longint cycle;
    int     pc;
    int     wa;
    data_t  wd;
  } retire_log_t;

  // Inputs of one cycle.
  typedef struct {
    ec_pkg::cfg_req_t  cfg_req;
    ec_pkg::prog_req_t prog_req;
    ec_pkg::in_vec_t   in_vec;
  } stim_t;

  // Outputs of one cycle.
  typedef struct {
    ec_pkg::retire_t      retire;
    ec_pkg::out_vec_t     out_vec;
    logic                 fault;
    ec_pkg::fault_cause_t cause;
    logic                 cfg_ack;
    logic                 prog_err;
  } obs_t;

  // ---------------------------------------------------------------------------
  // Address map and ALU, written from the specification's tables
  // ---------------------------------------------------------------------------
  function automatic bit addr_is_in(int addr);
    return addr >= IN_BASE && addr < IN_BASE + NIN;
  endfunction

  function automatic bit addr_is_out(int addr);
    return addr >= OUT_BASE && addr < OUT_BASE + NOUT;
  endfunction

  // Register file entry of an R or OUT address: OUT k sits after the R file.
  function automatic int rf_slot(int addr);
    return addr_is_out(addr) ? NREGS + (addr - OUT_BASE) : addr;
  endfunction

  function automatic int in_addr(int k);
    return IN_BASE + k;
  endfunction

  function automatic int out_addr(int k);
    return OUT_BASE + k;
  endfunction

  function automatic int to_signed16(data_t value);
    return value[15] ? int'(value) - 65536 : int'(value);
  endfunction

  function automatic data_t alu_model(ec_pkg::alu_func_e func, data_t operand, ec_pkg::imm_t imm);
    int simm_s;
    int op_s;
    int unsigned shamt;
    data_t simm;
    simm_s = imm[11] ? int'(imm) - 4096 : int'(imm);
    simm   = data_t'(simm_s);
    op_s   = to_signed16(operand);
    shamt  = int'(imm[3:0]);
    case (func)
      ec_pkg::ALU_ADD:  return data_t'(int'(operand) + int'(simm));
      ec_pkg::ALU_SUB:  return data_t'(int'(operand) - int'(simm));
      ec_pkg::ALU_RSUB: return data_t'(int'(simm) - int'(operand));
      ec_pkg::ALU_AND:  return operand & simm;
      ec_pkg::ALU_OR:   return operand | simm;
      ec_pkg::ALU_XOR:  return operand ^ simm;
      ec_pkg::ALU_SHL:  return data_t'(int'(operand) << shamt);
      ec_pkg::ALU_SHR:  return data_t'(int'(operand) >> shamt);
      ec_pkg::ALU_SRA:  return data_t'(op_s >>> shamt);
      ec_pkg::ALU_LDI:  return simm;
      ec_pkg::ALU_LUI:  return {imm, operand[3:0]};
      ec_pkg::ALU_SLT:  return (op_s < simm_s) ? data_t'(1) : data_t'(0);
      ec_pkg::ALU_SLTU: return (int'(operand) < int'(simm)) ? data_t'(1) : data_t'(0);
      ec_pkg::ALU_MIN:  return (op_s < simm_s) ? operand : simm;
      ec_pkg::ALU_MAX:  return (op_s > simm_s) ? operand : simm;
      default:          return data_t'((int'(operand) >> shamt) & 1);
    endcase
  endfunction

  // Fields of an instruction word, from the specification's layout.
  function automatic int word_target(instr_t word);
    return int'(word[31:26]);
  endfunction

  function automatic ec_pkg::alu_func_e word_func(instr_t word);
    return ec_pkg::alu_func_e'(word[25:22]);
  endfunction

  function automatic int word_wa(instr_t word);
    return int'(word[21:17]);
  endfunction

  function automatic int word_ra(instr_t word);
    return int'(word[16:12]);
  endfunction

  function automatic ec_pkg::imm_t word_imm(instr_t word);
    return word[11:0];
  endfunction

  // The specification's cycle count: the n-th retirement after fetch starts
  // in cycle start, with taken branches among the first n - 1.
  function automatic longint retire_due(longint start, longint n, longint taken);
    longint fill;
    longint penalty;
    fill = longint'(FILL_LATENCY);
    penalty = longint'(BRANCH_PENALTY);
    return start + (n - 1) + fill + penalty * taken;
  endfunction

  function automatic instr_t asm_word(int target, int func, int wa, int ra, int imm);
    instr_t word;
    word[31:26] = 6'(target);
    word[25:22] = 4'(func);
    word[21:17] = 5'(wa);
    word[16:12] = 5'(ra);
    word[11:0]  = 12'(imm);
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Knobs of a random run, read from plusargs; the defaults are the mixed
  // profile, each run list line shifts the weights
  // ---------------------------------------------------------------------------
  class ec_knobs;
    longint      cycles            = 40000;
    int          resets            = 3;
    int unsigned hazard_lo         = 35;  // percent of reads aimed at a writer 1 to 3 back
    int unsigned hazard_hi         = 80;
    int unsigned branch_lo         = 20;  // percent of words picked to give a zero result
    int unsigned branch_hi         = 55;
    int unsigned gap_max           = 1200;  // longest pause between two switches
    int unsigned align_pct         = 35;  // switches timed to a branch resolving
    int unsigned violate_pct       = 30;  // switches whose fields change while pending
    int unsigned drop_pct          = 15;  // switches whose valid falls before ack
    int unsigned bounce_pct        = 40;  // of those, valid low one cycle and high again
    int unsigned bad_write_pm      = 4;  // per mille per cycle: write at the active bank
    int unsigned pending_write_pct = 12;  // percent per pending cycle: write at its bank
    int unsigned reload_pm         = 4;  // per mille per cycle: start a program reload

    function void read_plusargs();
      int unsigned value;
      if ($value$plusargs("cycles=%d", value)) cycles = longint'(value);
      if ($value$plusargs("resets=%d", value)) resets = int'(value);
      if ($value$plusargs("hazard=%d", value)) begin
        hazard_lo = value;
        hazard_hi = value;
      end
      if ($value$plusargs("branch=%d", value)) begin
        branch_lo = value;
        branch_hi = value;
      end
      if ($value$plusargs("switch_gap=%d", value)) gap_max = (value < 41) ? 41 : value;
      if ($value$plusargs("align=%d", value)) align_pct = value;
      if ($value$plusargs("violate=%d", value)) violate_pct = value;
      if ($value$plusargs("drop=%d", value)) drop_pct = value;
      if ($value$plusargs("bounce=%d", value)) bounce_pct = value;
      if ($value$plusargs("bad_write=%d", value)) bad_write_pm = value;
      if ($value$plusargs("pending_write=%d", value)) pending_write_pct = value;
      if ($value$plusargs("reload=%d", value)) reload_pm = value;
    endfunction

    function string describe();
      return $sformatf(
          "cycles %0d resets %0d hazard %0d-%0d%% branch %0d-%0d%% gap<=%0d align %0d%% violate %0d%% drop %0d%% (bounce %0d%%) bad_write %0d/1000 pending_write %0d%% reload %0d/1000",
          cycles,
          resets,
          hazard_lo,
          hazard_hi,
          branch_lo,
          branch_hi,
          gap_max,
          align_pct,
          violate_pct,
          drop_pct,
          bounce_pct,
          bad_write_pm,
          pending_write_pct,
          reload_pm
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Random number source: xorshift, seeded from the run's plusarg
  // ---------------------------------------------------------------------------
  class ec_rng;
    local bit [63:0] state;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'hD1B5_4A32_D192_ED03;
      if (state == 0) state = 64'h1;
      repeat (8) void'(next());
    endfunction

    function bit [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction

    function bit percent(int unsigned pct);
      return below(100) < pct;
    endfunction

    function bit per_mille(int unsigned rate);
      return below(1000) < rate;
    endfunction

    function int range(int low, int high);
      return low + int'(below($unsigned(high - low + 1)));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Cover counters by name
  // ---------------------------------------------------------------------------
  class ec_cover;
    int unsigned count[string];

    // The test plan's cover points as covergroups, counted in the coverage
    // data file of a --coverage-user build (make coverage); a build without
    // it samples them and records nothing.
    int cv_distance;
    int cv_source;
    int cv_stage;
    int cv_switch_cycle;
    int cv_squash_slot;
    int cv_in_port;
    int cv_same_kind;
    int cv_cause;
    bit cv_clear;
    bit cv_faulted;
    int cv_drop_kind;
    int cv_reset_state;
    int cv_recover_kind;
    int cv_recover_when;

    // A read whose register was written one, two or three instructions
    // before, by program order, and where its operand came from.
    covergroup cg_hazard;
      cp_distance: coverpoint cv_distance {bins one = {1}; bins two = {2}; bins three = {3};}
      cp_source: coverpoint cv_source {
        bins bypass = {SRC_BYPASS};
        bins register_file = {SRC_REGFILE};
        bins input_sample = {SRC_INPUT};
      }
      x_distance_source: cross cp_distance, cp_source;
    endgroup

    // The operand select of every read: input sample, P3, P2, RT, file.
    covergroup cg_operand;
      cp_stage: coverpoint cv_stage {
        bins input_sample = {STAGE_INPUT};
        bins p3 = {STAGE_P3};
        bins p2 = {STAGE_P2};
        bins rt = {STAGE_RT};
        bins register_file = {STAGE_REGFILE};
      }
    endgroup

    // The switch cycle (0 to 4) in which BR holds a taken branch: the switch
    // was captured with the branch in BR, RT, P2, P3 or EX.
    covergroup cg_switch_branch;
      cp_switch_cycle: coverpoint cv_switch_cycle {
        bins cycle0 = {0};
        bins cycle1 = {1};
        bins cycle2 = {2};
        bins cycle3 = {3};
        bins cycle4 = {4};
      }
    endgroup

    // An OUT write in a slot squashed by a taken branch, by the slot's stage.
    covergroup cg_squash_out;
      cp_slot: coverpoint cv_squash_slot {
        bins rt = {1}; bins p2 = {2}; bins p3 = {3}; bins ex = {4};
      }
    endgroup

    // An IN read of a port whose sample changed in the cycle before.
    covergroup cg_in_read;
      cp_port: coverpoint cv_in_port {
        bins in0 = {0};
        bins in1 = {1};
        bins in2 = {2};
        bins in3 = {3};
        bins in4 = {4};
        bins in5 = {5};
        bins in6 = {6};
        bins in7 = {7};
      }
    endgroup

    covergroup cg_same_cycle_rw;
      cp_kind: coverpoint cv_same_kind {
        bins rt_write_r = {SAME_RT_WRITE_R};
        bins rt_write_out = {SAME_RT_WRITE_OUT};
        bins self_r = {SAME_SELF_R};
        bins self_out = {SAME_SELF_OUT};
      }
    endgroup

    // A fault of each cause, checked against hand values by the test.
    covergroup cg_fault;
      cp_cause: coverpoint cv_cause {
        bins wa = {CAUSE_WA};
        bins wd = {CAUSE_WD};
        bins pc = {CAUSE_PC};
        bins switch_copies = {CAUSE_SWITCH};
      }
    endgroup

    // Every load, with and without clear, with the fault latched or not.
    covergroup cg_switch_clear;
      cp_clear: coverpoint cv_clear;
      cp_faulted: coverpoint cv_faulted;
      x_clear_faulted: cross cp_clear, cp_faulted;
    endgroup

    covergroup cg_write_drop;
      cp_kind: coverpoint cv_drop_kind {
        bins active = {DROP_ACTIVE};
        bins active_while_pending = {DROP_ACTIVE_PENDING};
        bins pending = {DROP_PENDING};
        bins in_reset = {DROP_IN_RESET};
      }
    endgroup

    // The switch state of the cycle in which reset asserts.
    covergroup cg_reset;
      cp_state: coverpoint cv_reset_state {
        bins idle_halted = {RESET_IDLE_HALTED};
        bins idle_running = {RESET_IDLE_RUNNING};
        bins drain = {RESET_DRAIN};
        bins load = {RESET_LOAD};
        bins ack = {RESET_ACK};
      }
    endgroup

    // One clearing switch ends the fault of a difference that stays until
    // the load: either machine's bank select, either switch copy's started
    // flag, flipped while running or in the clearing switch's drain; a flip
    // in the load cycle of a switch with no fault latched is flagged there
    // and ended by the next clearing switch; a flip in the load cycle of the
    // clearing switch itself (fault latched) is not counted.
    covergroup cg_recovery;
      cp_kind: coverpoint cv_recover_kind {
        bins pipe_bank = {RECOVER_PIPE_BANK};
        bins checker_bank = {RECOVER_CHECKER_BANK};
        bins copy_a_started = {RECOVER_STARTED_A};
        bins copy_b_started = {RECOVER_STARTED_B};
      }
      cp_when: coverpoint cv_recover_when {
        bins running = {WHEN_RUNNING};
        bins drain = {WHEN_DRAIN};
        bins load = {WHEN_LOAD};
        bins recovery_load = {WHEN_RECOVERY_LOAD};
      }
      x_kind_when: cross cp_kind, cp_when;
    endgroup

    function new();
      cg_hazard = new();
      cg_operand = new();
      cg_switch_branch = new();
      cg_squash_out = new();
      cg_in_read = new();
      cg_same_cycle_rw = new();
      cg_fault = new();
      cg_switch_clear = new();
      cg_write_drop = new();
      cg_reset = new();
      cg_recovery = new();
    endfunction

    function void sample_hazard(int distance, int source);
      cv_distance = distance;
      cv_source   = source;
      cg_hazard.sample();
    endfunction

    function void sample_operand(int stage);
      cv_stage = stage;
      cg_operand.sample();
    endfunction

    function void sample_switch_branch(int switch_cycle);
      cv_switch_cycle = switch_cycle;
      cg_switch_branch.sample();
    endfunction

    function void sample_squash_out(int slot);
      cv_squash_slot = slot;
      cg_squash_out.sample();
    endfunction

    function void sample_in_read(int port);
      cv_in_port = port;
      cg_in_read.sample();
    endfunction

    function void sample_same_cycle_rw(int kind);
      cv_same_kind = kind;
      cg_same_cycle_rw.sample();
    endfunction

    function void sample_fault(int cause);
      cv_cause = cause;
      cg_fault.sample();
    endfunction

    function void sample_switch_clear(bit clear, bit faulted);
      cv_clear   = clear;
      cv_faulted = faulted;
      cg_switch_clear.sample();
    endfunction

    function void sample_write_drop(int kind);
      cv_drop_kind = kind;
      cg_write_drop.sample();
    endfunction

    function void sample_reset(int state);
      cv_reset_state = state;
      cg_reset.sample();
    endfunction

    function void sample_recovery(int kind, int when);
      cv_recover_kind = kind;
      cv_recover_when = when;
      cg_recovery.sample();
    endfunction

    function void declare(string name);
      if (!count.exists(name)) count[name] = 0;
    endfunction

    function void hit(string name);
      if (count.exists(name)) count[name]++;
      else count[name] = 1;
    endfunction

    function int unsigned get(string name);
      return count.exists(name) ? count[name] : 0;
    endfunction

    function void report();
      string key;
      if (count.first(key) != 0) begin
        do begin
            $display("COVER %-40s %0d", key, count[key]);
            end while (count.next(key) != 0);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Constrained-random items: one randomize() per switch or program; the
  // knob values enter as state variables of the constraints
  // ---------------------------------------------------------------------------
  class ec_switch_item;
    rand bit                bank;
    rand bit          [5:0] entry_pc;
    rand bit                clear;
    rand bit                drop_early;
    rand int unsigned       drop_cycle;
    rand bit                bounce;
    rand bit                mutate;
    rand int unsigned       hold_cycles;
    rand int unsigned       gap;
    rand bit                align_branch;
    rand int unsigned       align_offset;
    int unsigned            gap_max       = 1200;
    int unsigned            align_pct     = 35;
    int unsigned            violate_pct   = 30;
    int unsigned            drop_pct      = 15;
    int unsigned            bounce_pct    = 40;

    constraint c_clear {
      clear dist {
        1 := 50,
        0 := 50
      };
    }
    constraint c_entry {
      entry_pc dist {
        0 := 25,
        [1 : 63] :/ 75
      };
    }
    constraint c_drop {
      drop_early dist {
        1 := drop_pct,
        0 := 100 - drop_pct
      };
      drop_cycle inside {[1 : 5]};
      bounce dist {
        1 := bounce_pct,
        0 := 100 - bounce_pct
      };
    }
    constraint c_mutate {
      mutate dist {
        1 := violate_pct,
        0 := 100 - violate_pct
      };
    }
    constraint c_hold {
      hold_cycles dist {
        0 := 30,
        [1 : 3] :/ 50,
        [4 : 12] :/ 20
      };
    }
    constraint c_gap {
      gap dist {
        0 := 12,
        [1 : 40] :/ 18,
        [41 : gap_max] :/ 70
      };
    }
    constraint c_align {
      align_branch dist {
        1 := align_pct,
        0 := 100 - align_pct
      };
      align_offset inside {[0 : 4]};
    }

    function void set_knobs(ec_knobs knobs);
      gap_max = knobs.gap_max;
      align_pct = knobs.align_pct > 100 ? 100 : knobs.align_pct;
      violate_pct = knobs.violate_pct > 100 ? 100 : knobs.violate_pct;
      drop_pct = knobs.drop_pct > 100 ? 100 : knobs.drop_pct;
      bounce_pct = knobs.bounce_pct > 100 ? 100 : knobs.bounce_pct;
    endfunction
  endclass

  class ec_prog_profile;
    rand int unsigned hazard_pct;
    rand int unsigned zero_pct;
    rand int unsigned self_pct;
    rand int unsigned in_read_pct;
    rand int unsigned in_write_pct;
    rand int unsigned out_write_pct;
    rand int unsigned near_pct;
    rand int unsigned out_read_pct;
    int unsigned      hazard_lo      = 35;
    int unsigned      hazard_hi      = 80;
    int unsigned      zero_lo        = 20;
    int unsigned      zero_hi        = 55;

    constraint c_ranges {
      hazard_pct inside {[hazard_lo : hazard_hi]};
      zero_pct inside {[zero_lo : zero_hi]};
      self_pct inside {[1 : 6]};
      in_read_pct inside {[6 : 25]};
      in_write_pct inside {[3 : 12]};
      out_write_pct inside {[8 : 25]};
      near_pct inside {[40 : 90]};
      out_read_pct inside {[3 : 12]};
    }
  endclass

  // ---------------------------------------------------------------------------
  // Program generator: hazards at distance one to three, dense branching
  // ---------------------------------------------------------------------------
  class ec_prog_gen;
    ec_rng rng;
    ec_prog_profile profile;

    function new(ec_rng rng_in, int unsigned seed, ec_knobs knobs);
      rng = rng_in;
      profile = new();
      profile.srandom(seed);
      profile.hazard_lo = knobs.hazard_lo;
      profile.hazard_hi = knobs.hazard_hi;
      profile.zero_lo   = knobs.branch_lo;
      profile.zero_hi   = knobs.branch_hi;
    endfunction

    local function int pick_imm();
      case (rng.below(
          6
      ))
        0: return 0;
        1: return 1;
        2: return 'hFFF;
        3: return rng.range(0, 15);
        4: return rng.range('h7F0, 'h80F);
        default: return int'(rng.below(4096));
      endcase
    endfunction

    local function int pick_write_addr();
      if (rng.percent(profile.in_write_pct)) return in_addr(int'(rng.below(NIN)));
      if (rng.percent(profile.out_write_pct)) return out_addr(int'(rng.below(NOUT)));
      if (rng.percent(70)) return int'(rng.below(6));
      return int'(rng.below(NREGS));
    endfunction

    // One word at addr; recent_wa holds the write addresses of addr-1..addr-3.
    function instr_t gen_word(int addr, int recent_wa[3]);
      int func;
      int wa;
      int ra;
      int imm;
      int target;
      int distance;
      wa = pick_write_addr();
      if (rng.percent(profile.hazard_pct)) begin
        distance = rng.percent(50) ? 1 : (rng.percent(60) ? 2 : 3);
        ra = recent_wa[distance-1];
      end else if (rng.percent(profile.in_read_pct)) begin
        ra = in_addr(int'(rng.below(NIN)));
      end else if (rng.percent(profile.out_read_pct)) begin
        ra = out_addr(int'(rng.below(NOUT)));
      end else begin
        ra = rng.percent(70) ? int'(rng.below(6)) : int'(rng.below(NREGS));
      end
      if (rng.percent(profile.zero_pct)) begin
        // Functions whose result is often zero, so branches are dense.
        case (rng.below(
            10
        ))
          0: begin
            func = int'(ec_pkg::ALU_AND);
            imm  = 1 << rng.below(4);
          end
          1: begin
            func = int'(ec_pkg::ALU_AND);
            imm  = 0;
          end
          2: begin
            func = int'(ec_pkg::ALU_BTST);
            imm  = int'(rng.below(16));
          end
          3: begin
            func = int'(ec_pkg::ALU_SLT);
            imm  = rng.range(0, 3);
          end
          4: begin
            func = int'(ec_pkg::ALU_SHR);
            imm  = rng.range(12, 15);
          end
          5: begin
            func = int'(ec_pkg::ALU_SUB);
            imm  = rng.range(0, 2);
          end
          6: begin
            func = int'(ec_pkg::ALU_LDI);
            imm  = 0;
          end
          7: begin
            func = int'(ec_pkg::ALU_SLTU);
            imm  = rng.range(0, 2);
          end
          8: begin
            func = int'(ec_pkg::ALU_XOR);
            imm  = rng.range(0, 1);
          end
          default: begin
            func = int'(ec_pkg::ALU_RSUB);
            imm  = rng.range(0, 2);
          end
        endcase
      end else begin
        func = int'(rng.below(16));
        imm  = pick_imm();
      end
      if (rng.percent(profile.self_pct)) begin
        target = addr;
      end else if (rng.percent(profile.near_pct)) begin
        target = (addr + rng.range(-6, 6) + PROG_WORDS) % PROG_WORDS;
      end else begin
        target = int'(rng.below(PROG_WORDS));
      end
      return asm_word(target, func, wa, ra, imm);
    endfunction

    function bit gen_program(output instr_t prog[PROG_WORDS]);
      int recent_wa[3];
      if (profile.randomize() == 0) return 1'b0;
      recent_wa = '{0, 1, 2};
      for (int addr = 0; addr < PROG_WORDS; addr++) begin
        prog[addr]   = gen_word(addr, recent_wa);
        recent_wa[2] = recent_wa[1];
        recent_wa[1] = recent_wa[0];
        recent_wa[0] = word_wa(prog[addr]);
      end
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference model: the unpipelined machine, executed at each instruction's
  // fetch cycle, with the specification's timing; the checker steps at the
  // retirement; switch controller, store guard, fault and output pins.
  // ---------------------------------------------------------------------------
  class ec_model;
    ec_cover cov;
    string problems[$];

    instr_t mem[2][PROG_WORDS];
    bit known[2][PROG_WORDS];

    sw_state_e sw_state;
    int drain_cnt;
    bit cap_bank;
    int cap_entry;
    bit cap_clear;
    longint cap_cycle;
    bit captured_now;
    bit started;
    // A deliberate upset of one switch copy's started flag: that copy's flag
    // is started ^ started_flip[copy] until the next load or reset.
    bit started_flip[2];
    bit br_in_switch;
    bit valid_low_in_switch;
    bit fields_changed_in_switch;
    sw_state_e prev_state;

    int pc;
    bit bank;
    data_t regs[NUM_RF];
    longint seg_start;
    int seg_n;
    int seg_b;
    ec_pkg::in_vec_t in_sample;
    // The sample before in_sample, for the IN-read cover point.
    ec_pkg::in_vec_t in_sample_prev;
    // Switch cycle (0 to 4) in which BR held a taken branch, if it did.
    int br_switch_cycle;
    retire_rec_t rq[$];
    longint hist_cycle[$];
    int hist_wa[$];
    longint squash_fetch;
    int squash_pc;

    int chk_pc;
    bit chk_bank;
    data_t chk_regs[NUM_RF];
    int vpc;

    bit fault;
    ec_pkg::fault_cause_t cause;
    ec_pkg::out_vec_t out_pins;
    // The output ports' commit register: the request of the last cycle,
    // which reaches the pins at the end of this one.
    bit commit_safe;
    bit commit_we;
    int commit_idx;
    data_t commit_val;
    bit prog_err;
    longint br_taken_cycle;
    longint first_mismatch_cycle;
    longint last_retire_cycle;
    int unsigned drops;

    function new(ec_cover cov_in);
      cov = cov_in;
      for (int b = 0; b < 2; b++) begin
        for (int a = 0; a < PROG_WORDS; a++) begin
          known[b][a] = 1'b0;
          mem[b][a]   = '0;
        end
      end
      first_mismatch_cycle = -1;
      reset_state();
    endfunction

    function void problem(string msg);
      problems.push_back(msg);
    endfunction

    // General registers reset to 0, OUT registers to SAFE_OUT.
    function void reset_regs(ref data_t file[NUM_RF]);
      for (int i = 0; i < NUM_RF; i++) file[i] = (i < NREGS) ? '0 : TB_SAFE_OUT[i-NREGS];
    endfunction

    // State after an asynchronous reset; the store keeps its contents.
    function void reset_state();
      sw_state = ST_IDLE;
      prev_state = ST_IDLE;
      drain_cnt = 0;
      cap_bank = 1'b0;
      cap_entry = 0;
      cap_clear = 1'b0;
      cap_cycle = -100;
      captured_now = 1'b0;
      started = 1'b0;
      started_flip = '{1'b0, 1'b0};
      pc = 0;
      bank = 1'b0;
      reset_regs(regs);
      reset_regs(chk_regs);
      chk_pc = 0;
      chk_bank = 1'b0;
      vpc = 0;
      seg_start = 0;
      seg_n = 0;
      seg_b = 0;
      rq.delete();
      hist_cycle.delete();
      hist_wa.delete();
      squash_fetch = -100;
      squash_pc = 0;
      fault = 1'b0;
      cause = '0;
      out_pins = TB_SAFE_OUT;
      commit_safe = 1'b1;
      commit_we = 1'b0;
      commit_idx = 0;
      commit_val = '0;
      prog_err = 1'b0;
      br_taken_cycle = -100;
      last_retire_cycle = -100;
    endfunction

    function bit bank_ready(bit b);
      for (int a = 0; a < PROG_WORDS; a++) if (!known[b][a]) return 1'b0;
      return 1'b1;
    endfunction

    // Fetch cycle of the next instruction of the running program: the n-th
    // fetch after the start is s + (n - 1) + 4 per taken branch so far.
    function longint next_fetch();
      return seg_start + longint'(seg_n) + longint'(BRANCH_PENALTY * seg_b);
    endfunction

    function bit copy_started(int copy);
      return started ^ started_flip[copy];
    endfunction

    // Fetch stop is the OR of both copies' stops (not started, or pending)
    // and the latched fault.
    function bit fetch_running();
      return copy_started(0) && copy_started(1) && !fault && !(sw_state inside {ST_DRAIN, ST_LOAD});
    endfunction

    // A recovery load: the load cycle of both copies with the fault
    // latched. The bank selects and the copies' started flags are not
    // compared there (both are written at its edge).
    function bit recovery_load();
      return sw_state == ST_LOAD && fault;
    endfunction

    // The live compare of the two switch copies.
    function bit copies_differ();
      return started_flip[0] != started_flip[1] && !recovery_load();
    endfunction

    // fault_o: the latched fault or the live switch-copy compare.
    function bit fault_pin();
      return fault || copies_differ();
    endfunction

    function bit pending();
      return sw_state inside {ST_DRAIN, ST_LOAD};
    endfunction

    // Would the instruction fetched in cycle c be a taken branch (BR in c+4)?
    function bit peek_taken(longint c);
      instr_t word;
      data_t operand;
      int ra;
      if (!fetch_running() || c != next_fetch() || !known[bank][pc]) return 1'b0;
      word = mem[bank][pc];
      ra = word_ra(word);
      operand = addr_is_in(ra) ? in_sample[ra-IN_BASE] : regs[rf_slot(ra)];
      return alu_model(word_func(word), operand, word_imm(word)) == '0;
    endfunction

    // Does BR hold a taken branch in cycle c + k (0 <= k <= 4)?
    function bit br_at(longint c, int k);
      if (k == 0) return br_taken_cycle == c;
      if (k == 4) return peek_taken(c);
      foreach (rq[i]) if (rq[i].taken && rq[i].cycle + 1 == c + longint'(k)) return 1'b1;
      return 1'b0;
    endfunction

    // Deliberate upsets: one register entry of one machine takes a new value
    // between two edges. The pipeline's entry is its architectural value only
    // when no slot in flight writes it.
    function void upset_pipe_reg(int slot, data_t value);
      foreach (rq[i]) begin
        if (!addr_is_in(rq[i].wa) && rf_slot(rq[i].wa) == slot)
          problem($sformatf("upset of pipeline entry %0d while a slot in flight writes it", slot));
      end
      regs[slot] = value;
    endfunction

    function void upset_chk_reg(int slot, data_t value);
      chk_regs[slot] = value;
    endfunction

    // One machine's bank select flips between two edges; it holds until the
    // next load or reset.
    function void upset_bank(bit in_checker);
      if (in_checker) chk_bank = !chk_bank;
      else bank = !bank;
    endfunction

    function void upset_started(int copy);
      started_flip[copy] = !started_flip[copy];
    endfunction

    // Cover points of one fetch, from the fetch history (the last four
    // fetches since the load, oldest first): the operand's stage, the
    // newest writer of the register by program order, IN reads of a
    // changing sample, and same-cycle reads and writes of one register.
    local function void sample_operand_covers(longint c, retire_rec_t rec);
      int stage;
      int n;
      stage = rec.reads_in ? STAGE_INPUT : STAGE_REGFILE;
      n = hist_cycle.size();
      if (!rec.reads_in) begin
        for (int d = 3; d >= 1; d--) begin
          foreach (hist_cycle[i]) begin
            if (hist_cycle[i] == c - longint'(d) && hist_wa[i] == rec.ra) stage = d;
          end
        end
      end
      cov.sample_operand(stage);
      for (int d = 1; d <= 3 && d <= n; d++) begin
        if (hist_wa[n-d] == rec.ra) begin
          if (rec.reads_in) cov.sample_hazard(d, SRC_INPUT);
          else if (c - hist_cycle[n-d] <= longint'(FILL_LATENCY)) cov.sample_hazard(d, SRC_BYPASS);
          else cov.sample_hazard(d, SRC_REGFILE);
          break;
        end
      end
      if (rec.reads_in && in_sample[rec.ra-IN_BASE] != in_sample_prev[rec.ra-IN_BASE])
        cov.sample_in_read(rec.ra - IN_BASE);
      if (!rec.reads_in) begin
        foreach (hist_cycle[i]) begin
          if (hist_cycle[i] == c - longint'(FILL_LATENCY) && hist_wa[i] == rec.ra)
            cov.sample_same_cycle_rw(addr_is_out(rec.ra) ? SAME_RT_WRITE_OUT : SAME_RT_WRITE_R);
        end
        if (rec.wa == rec.ra)
          cov.sample_same_cycle_rw(addr_is_out(rec.ra) ? SAME_SELF_OUT : SAME_SELF_R);
      end
    endfunction

    local function void execute(longint c);
      instr_t word;
      retire_rec_t rec;
      data_t operand;
      word = mem[bank][pc];
      if (!known[bank][pc])
        problem($sformatf("fetch of an unwritten word bank %0d pc %0d", bank, pc));
      rec.fetch_cycle = c;
      rec.pc = pc;
      rec.bank = bank;
      rec.word = word;
      rec.wa = word_wa(word);
      rec.ra = word_ra(word);
      rec.reads_in = addr_is_in(rec.ra);
      rec.in_operand = rec.reads_in ? in_sample[rec.ra-IN_BASE] : '0;
      operand = rec.reads_in ? rec.in_operand : regs[rf_slot(rec.ra)];
      rec.wd = alu_model(word_func(word), operand, word_imm(word));
      rec.taken = rec.wd == '0;
      // n-th retirement of the segment: s + (n - 1) + fill latency + 4 B.
      rec.cycle = retire_due(seg_start, longint'(seg_n) + 1, longint'(seg_b));
      rec.next_pc = rec.taken ? word_target(word) : (pc + 1) % PROG_WORDS;
      sample_operand_covers(c, rec);
      // Cover: which bypass the operand takes, newest writer first.
      if (!rec.reads_in) begin
        for (int d = 1; d <= 4; d++) begin
          int found;
          found = -1;
          foreach (hist_cycle[i]) begin
            if (hist_cycle[i] == c - longint'(d) && !addr_is_in(hist_wa[i]) && hist_wa[i] == rec.ra)
              found = i;
          end
          if (found >= 0) begin
            case (d)
              1: cov.hit("bypass_p3");
              2: cov.hit("bypass_p2");
              3: cov.hit("bypass_rt_same_cycle_write");
              default: cov.hit("read_regfile_after_write");
            endcase
            break;
          end
        end
      end
      cov.hit($sformatf("alu_func_%02d", int'(word_func(word))));
      if (rec.reads_in) cov.hit("read_in_addr");
      if (addr_is_out(rec.ra)) cov.hit("read_out_addr");
      if (addr_is_in(rec.wa)) cov.hit("write_in_addr");
      if (addr_is_out(rec.wa)) cov.hit("write_out_addr");
      if (rec.taken) begin
        cov.hit("taken_branch");
        if (word_target(word) == pc) cov.hit("branch_to_self");
        if (addr_is_in(rec.wa)) cov.hit("taken_branch_writing_in_addr");
        squash_fetch = c;
        squash_pc = pc;
      end
      if (!addr_is_in(rec.wa)) regs[rf_slot(rec.wa)] = rec.wd;
      hist_cycle.push_back(c);
      hist_wa.push_back(rec.wa);
      if (hist_cycle.size() > 4) begin
        void'(hist_cycle.pop_front());
        void'(hist_wa.pop_front());
      end
      pc = rec.next_pc;
      seg_n++;
      if (rec.taken) seg_b++;
      rq.push_back(rec);
    endfunction

    // The checker executes the retiring instruction from its own state. It
    // writes its own result and steps on every retirement, agreeing or not;
    // only an agreeing OUT write goes to the output ports.
    local function void checker_step(retire_rec_t rec, ref ec_pkg::fault_cause_t mm, ref bit out_we,
                                     ref int out_idx, ref data_t out_val);
      instr_t word;
      data_t operand;
      data_t result;
      int ra;
      int wa;
      word = mem[chk_bank][chk_pc];
      ra = word_ra(word);
      wa = word_wa(word);
      operand = addr_is_in(ra) ? rec.in_operand : chk_regs[rf_slot(ra)];
      result = alu_model(word_func(word), operand, word_imm(word));
      if (chk_pc != vpc) mm.pc_mismatch = 1'b1;
      if (wa != rec.wa) mm.wa_mismatch = 1'b1;
      if (result != rec.wd) mm.wd_mismatch = 1'b1;
      if (!addr_is_in(wa)) chk_regs[rf_slot(wa)] = result;
      chk_pc = (result == '0) ? word_target(word) : (chk_pc + 1) % PROG_WORDS;
      if (mm == '0) begin
        if (addr_is_out(wa)) begin
          out_we  = 1'b1;
          out_idx = wa - OUT_BASE;
          out_val = result;
        end
      end
    endfunction

    // Advance from cycle c to cycle c + 1 with the inputs of cycle c.
    function void step(longint c, stim_t s, bit in_reset);
      ec_pkg::fault_cause_t mm;
      bit out_we;
      int out_idx;
      data_t out_val;
      bit clear_load;
      bit drop;
      bit accept;
      bit next_fault;
      sw_state_e this_state;
      retire_rec_t rec;
      captured_now = 1'b0;
      if (in_reset) begin
        if (s.prog_req.valid) cov.sample_write_drop(DROP_IN_RESET);
        reset_state();
        in_sample_prev = in_sample;
        in_sample = s.in_vec;
        return;
      end
      // Store write guard, from the state of this cycle; the write itself
      // lands at the end of the cycle, after this cycle's reads.
      drop   = 1'b0;
      accept = 1'b0;
      if (s.prog_req.valid) begin
        bit hit_active;
        bit hit_pending;
        hit_active = (copy_started(0) || copy_started(1)) &&
            (s.prog_req.bank == bank || s.prog_req.bank == chk_bank);
        hit_pending = pending() && s.prog_req.bank == cap_bank;
        drop = hit_active || hit_pending;
        accept = !drop;
        if (drop) begin
          drops++;
          if (hit_active) cov.sample_write_drop(pending() ? DROP_ACTIVE_PENDING : DROP_ACTIVE);
          else cov.sample_write_drop(DROP_PENDING);
          if (hit_active) cov.hit("write_dropped_active_bank");
          if (hit_pending && !hit_active) cov.hit("write_dropped_pending_bank");
        end else begin
          cov.hit("write_accepted");
          if (sw_state == ST_IDLE && s.cfg_req.valid && s.prog_req.bank == s.cfg_req.bank)
            cov.hit("write_accepted_cycle0_to_switch_bank");
        end
      end
      // Fetch: the instruction in EX this cycle, unless fetch is stopped.
      if (fetch_running()) begin
        if (c > next_fetch()) problem($sformatf("model fetch fell behind at cycle %0d", c));
        if (c == next_fetch()) begin
          execute(c);
        end else if (c > squash_fetch && c <= squash_fetch + longint'(BRANCH_PENALTY)) begin
          instr_t squashed;
          squashed = mem[bank][(squash_pc+int'(c-squash_fetch))%PROG_WORDS];
          if (addr_is_out(word_wa(squashed))) begin
            cov.sample_squash_out(int'(c - squash_fetch));
            cov.hit("out_write_in_squashed_slot");
            if (c == squash_fetch + 1) cov.hit("out_write_squashed_in_rt");
          end
        end
      end
      // Retirement: the checker steps and compares; PC compared every cycle.
      mm = '0;
      out_we = 1'b0;
      out_idx = 0;
      out_val = '0;
      if (rq.size() > 0 && rq[0].cycle == c) begin
        rec = rq.pop_front();
        checker_step(rec, mm, out_we, out_idx, out_val);
        vpc = rec.next_pc;
        last_retire_cycle = c;
        if (rec.taken) br_taken_cycle = c + 1;
        if (sw_state != ST_IDLE) cov.hit("retire_during_drain");
      end else if (chk_pc != vpc && sw_state != ST_LOAD) begin
        // Not counted in a load cycle: both PCs are overwritten at its edge.
        mm.pc_mismatch = 1'b1;
      end
      // The bank selects, compared in every cycle but a recovery load; a
      // difference counts with the PC.
      if (bank != chk_bank && !recovery_load()) mm.pc_mismatch = 1'b1;
      if (copies_differ()) mm.switch_mismatch = 1'b1;
      if (mm != '0 && first_mismatch_cycle < 0) first_mismatch_cycle = c;
      // Switch controller.
      clear_load = 1'b0;
      this_state = sw_state;
      if (sw_state inside {ST_DRAIN, ST_LOAD}) begin
        if (br_taken_cycle == c && sw_state == ST_DRAIN) begin
          br_in_switch = 1'b1;
          br_switch_cycle = int'(c - cap_cycle);
        end
        if (!s.cfg_req.valid) valid_low_in_switch = 1'b1;
        if (s.cfg_req.bank != cap_bank || s.cfg_req.entry_pc != 6'(cap_entry) ||
            s.cfg_req.clear != cap_clear)
          fields_changed_in_switch = 1'b1;
      end
      case (sw_state)
        ST_IDLE: begin
          if (s.cfg_req.valid) begin
            cap_bank = s.cfg_req.bank;
            cap_entry = int'(s.cfg_req.entry_pc);
            cap_clear = s.cfg_req.clear;
            cap_cycle = c;
            captured_now = 1'b1;
            br_in_switch = br_taken_cycle == c;
            br_switch_cycle = 0;
            valid_low_in_switch = 1'b0;
            fields_changed_in_switch = 1'b0;
            if (prev_state == ST_ACK) cov.hit("valid_reraised_immediately");
            drain_cnt = 0;
            sw_state  = ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (drain_cnt == DRAIN_CYCLES - 1) sw_state = ST_LOAD;
          else drain_cnt++;
        end
        ST_LOAD: begin
          if (rq.size() != 0)
            problem($sformatf("slots still in flight at the load in cycle %0d", c));
          pc = cap_entry;
          bank = cap_bank;
          chk_pc = cap_entry;
          chk_bank = cap_bank;
          vpc = cap_entry;
          // Fetch starts in cycle 6 of the switch.
          seg_start = c + 1;
          seg_n = 0;
          seg_b = 0;
          hist_cycle.delete();
          hist_wa.delete();
          squash_fetch = -100;
          started = 1'b1;
          started_flip = '{1'b0, 1'b0};
          if (cap_clear) begin
            reset_regs(regs);
            reset_regs(chk_regs);
          end
          clear_load = cap_clear;
          cov.hit(cap_clear ? "switch_with_clear" : "switch_without_clear");
          cov.hit(cap_bank ? "switch_to_bank1" : "switch_to_bank0");
          if (br_in_switch) begin
            cov.hit("switch_during_branch_resolve");
            cov.sample_switch_branch(br_switch_cycle);
          end
          cov.sample_switch_clear(cap_clear, fault);
          if (valid_low_in_switch) cov.hit("valid_dropped_before_ack");
          if (fields_changed_in_switch) cov.hit("fields_changed_while_pending");
          if (fault)
            cov.hit(
                cap_clear ? "clearing_switch_while_faulted" : "non_clearing_switch_while_faulted");
          sw_state = ST_ACK;
        end
        default: begin
          // A request released during the drain or load gets ack for one
          // cycle; a valid high again by then is a new request.
          if (valid_low_in_switch && s.cfg_req.valid) cov.hit("released_request_high_again_at_ack");
          if (!s.cfg_req.valid || valid_low_in_switch) sw_state = ST_IDLE;
        end
      endcase
      // Fault latch, cause record and output pins.
      next_fault = (mm != '0) ? 1'b1 : (clear_load ? 1'b0 : fault);
      if (mm != '0 && !fault) cause = mm;
      else if (clear_load && mm == '0) cause = '0;
      // Output ports: a cycle's request (safe, or a checked write) enters
      // the commit register at its closing edge and the pins at the next.
      if (commit_safe) out_pins = TB_SAFE_OUT;
      else if (commit_we) out_pins[commit_idx] = commit_val;
      commit_safe = fault || mm != '0 || clear_load;
      commit_we = out_we;
      commit_idx = out_idx;
      commit_val = out_val;
      fault = next_fault;
      prog_err = drop;
      if (accept) begin
        mem[s.prog_req.bank][s.prog_req.addr]   = s.prog_req.data;
        known[s.prog_req.bank][s.prog_req.addr] = 1'b1;
      end
      in_sample_prev = in_sample;
      in_sample = s.in_vec;
      prev_state = this_state;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Driver: the input pins and the raw reset
  // ---------------------------------------------------------------------------
  class ec_driver;
    virtual ec_top_if vif;

    function new(virtual ec_top_if vif_in);
      vif = vif_in;
    endfunction

    // Inputs change after the falling edge; the rising edge that ends the
    // cycle samples them.
    function void drive(stim_t s);
      vif.cfg_req  = s.cfg_req;
      vif.prog_req = s.prog_req;
      vif.in_vec   = s.in_vec;
    endfunction

    function void set_reset(bit asserted);
      vif.rst_ni = !asserted;
    endfunction

    // Reset asserted between edges; returns whether out_o was at SAFE_OUT
    // within the time step of the assertion (through the flops' async reset).
    task assert_reset_now(output bit safe_same_step);
      longint t0;
      #2;
      vif.rst_ni = 1'b0;
      t0 = longint'($time);
      fork
        wait (vif.out_vec === TB_SAFE_OUT);
        #1;
      join_any
      disable fork;
      safe_same_step = longint'($time) == t0 && vif.out_vec === TB_SAFE_OUT;
    endtask

    task release_reset_now();
      #1;
      vif.rst_ni = 1'b1;
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Monitors: the output pins, and the pipeline's retire slot (internal,
  // read through the hierarchy into the interface)
  // ---------------------------------------------------------------------------
  class ec_pin_monitor;
    virtual ec_top_if vif;

    function new(virtual ec_top_if vif_in);
      vif = vif_in;
    endfunction

    function void sample (ref obs_t o);
      o.out_vec = vif.out_vec;
      o.fault = vif.fault;
      o.cause = vif.fault_cause;
      o.cfg_ack = vif.cfg_ack;
      o.prog_err = vif.prog_err;
    endfunction
  endclass

  class ec_retire_monitor;
    virtual ec_top_if vif;

    function new(virtual ec_top_if vif_in);
      vif = vif_in;
    endfunction

    function void sample (ref obs_t o);
      o.retire = vif.retire;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Target meter, retirement cycle: from the retire slot alone, the n-th
  // retirement after fetch starts in cycle s is due in
  // s + (n - 1) + FILL_LATENCY + BRANCH_PENALTY * B, B the taken branches
  // (zero results) among the first n - 1; fetch starts in cycle 6 of a switch.
  // ---------------------------------------------------------------------------
  class ec_cycle_meter;
    bit seg_valid;
    longint seg_start;
    int seg_n;
    int seg_b;
    bit next_valid;
    longint next_start;
    longint next_from;
    longint unsigned measured;
    longint unsigned exact;

    // A switch captured in cycle0 starts the next program in cycle0 + 6;
    // retirements up to the end of its drain still belong to the old one.
    function void switch_captured(longint cycle0);
      next_valid = 1'b1;
      next_start = cycle0 + longint'(ACK_LATENCY);
      next_from  = cycle0 + longint'(DRAIN_CYCLES) + 1;
    endfunction

    function void reset_seen();
      seg_valid  = 1'b0;
      next_valid = 1'b0;
    endfunction

    // From the end of a switch's drain, retirements count in its program.
    function void advance(longint cycle);
      if (next_valid && cycle >= next_from) begin
        seg_valid = 1'b1;
        seg_start = next_start;
        seg_n = 0;
        seg_b = 0;
        next_valid = 1'b0;
      end
    endfunction

    // Returns whether the retirement came in its due cycle; due is -1 when
    // no program was started.
    function bit retired(longint cycle, bit taken, output longint due);
      bit on_time;
      advance(cycle);
      measured++;
      seg_n++;
      due = seg_valid ? retire_due(seg_start, longint'(seg_n), longint'(seg_b)) : -1;
      on_time = seg_valid && due == cycle;
      if (taken) seg_b++;
      if (on_time) exact++;
      return on_time;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Target meter, cfg_ack_o latency: cycles from cycle 0 of each switch (the
  // cycle whose closing edge first samples valid) to the rise of cfg_ack_o
  // ---------------------------------------------------------------------------
  class ec_ack_meter;
    bit pending;
    longint cycle0;
    int unsigned switches;
    int unsigned on_time;
    int unsigned aborted;
    int worst;

    function void switch_captured(longint c0);
      pending = 1'b1;
      cycle0  = c0;
    endfunction

    function void reset_seen();
      if (pending) aborted++;
      pending = 1'b0;
    endfunction

    // One cycle's observation; returns a message on a miss.
    function string observe(longint cycle, bit ack_rise);
      int latency;
      if (!pending) return ack_rise ? "cfg_ack_o rose without a captured request" : "";
      latency = int'(cycle - cycle0);
      if (ack_rise || latency > ACK_LATENCY) begin
        switches++;
        pending = 1'b0;
        if (latency > worst) worst = latency;
        if (ack_rise && latency <= ACK_LATENCY) begin
          on_time++;
          return "";
        end
        return ack_rise ? $sformatf(
            "cfg_ack_o rose %0d cycles after the request", latency
        ) : $sformatf(
            "no cfg_ack_o within %0d cycles of the request", ACK_LATENCY
        );
      end
      return "";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard: every observed cycle against the model, both target meters,
  // the counters and the final verdict
  // ---------------------------------------------------------------------------
  // Check and error counts, error lines and the verdict come from the shared
  // bench report; the scoreboard adds the cycle to each line and prints the
  // target figures before a run stops at the error limit.
  class ec_scoreboard extends ec_tb_pkg::ec_tb_report;
    ec_model model;
    ec_cover cov;
    ec_cycle_meter cycle_meter;
    ec_ack_meter ack_meter;
    longint cyc;
    bit verbose;
    // fault_o must stay low except inside a deliberate upset window.
    bit fault_allowed;
    longint unsigned ret_checked;
    longint unsigned ret_match;
    longint unsigned out_changes;
    int unsigned prog_err_pulses;
    int unsigned resets_in_operation;
    int unsigned fault_cycles;
    bit prev_ack;
    ec_pkg::out_vec_t prev_out;
    retire_log_t ret_log[$];
    // Run name for the report, and whether this run must measure the targets.
    string run_name;
    bit targets_required;
    bit aborting;

    function new(ec_model model_in, ec_cover cov_in);
      super.new(MAX_ERRORS, 1'b1);
      model = model_in;
      cov = cov_in;
      cycle_meter = new();
      ack_meter = new();
      prev_out = TB_SAFE_OUT;
    endfunction

    virtual function void error(string message);
      super.error($sformatf("cycle %0d: %s", cyc, message));
    endfunction

    // At the error limit: the targets measured so far, then the stop.
    virtual function void before_stop();
      aborting = 1'b1;
      stop_at_limit = 1'b0;
      report_targets();
      $display("%s: stopping at cycle %0d", run_name, cyc);
    endfunction

    function void expect_true(bit cond, string msg);
      checks++;
      if (!cond) error(msg);
    endfunction

    function void switch_captured(longint cycle0);
      cycle_meter.switch_captured(cycle0);
      ack_meter.switch_captured(cycle0);
    endfunction

    function void reset_seen();
      cycle_meter.reset_seen();
      ack_meter.reset_seen();
      prev_ack = 1'b0;
    endfunction

    local function void check_retirement(obs_t o);
      bit exp_ret;
      retire_rec_t rec;
      exp_ret = model.rq.size() > 0 && model.rq[0].cycle == cyc;
      if (model.rq.size() > 0 && model.rq[0].cycle < cyc) error("model: a retirement was skipped");
      checks++;
      if (o.retire.valid !== exp_ret) begin
        if (exp_ret) begin
          rec = model.rq[0];
          error($sformatf(
                "retirement missing: expected pc %0d wa %0d wd %h in this cycle (fetched %0d)",
                rec.pc,
                rec.wa,
                rec.wd,
                rec.fetch_cycle
                ));
        end else begin
          error($sformatf("unexpected retirement: wa %0d wd %h", o.retire.wa, o.retire.wd));
        end
      end else if (exp_ret) begin
        bit ok;
        rec = model.rq[0];
        ok  = 1'b1;
        ret_checked++;
        checks++;
        if (int'(o.retire.wa) != rec.wa || o.retire.wd !== rec.wd) begin
          ok = 1'b0;
          error($sformatf(
                "retirement pc %0d: expected wa %0d wd %h, got wa %0d wd %h",
                rec.pc,
                rec.wa,
                rec.wd,
                o.retire.wa,
                o.retire.wd
                ));
        end
        if (rec.reads_in) begin
          checks++;
          if (o.retire.in_operand !== rec.in_operand) begin
            ok = 1'b0;
            error($sformatf(
                  "retirement pc %0d: in-operand expected %h got %h",
                  rec.pc,
                  rec.in_operand,
                  o.retire.in_operand
                  ));
          end
        end
        if (ok) ret_match++;
        ret_log.push_back('{cycle: cyc, pc: rec.pc, wa: int'(o.retire.wa), wd: o.retire.wd});
        if (ret_log.size() > 4096) void'(ret_log.pop_front());
        if (verbose)
          $display(
              "cycle %0d retire pc %0d wa %0d wd %h%s",
              cyc,
              rec.pc,
              rec.wa,
              rec.wd,
              rec.taken ? " taken" : ""
          );
      end
      // Retirement-cycle target, from the observed slot alone.
      if (o.retire.valid === 1'b1) begin
        longint due;
        checks++;
        if (!cycle_meter.retired(cyc, o.retire.wd == '0, due))
          error($sformatf(
                "retirement-cycle target missed: retirement in cycle %0d, due in %0d", cyc, due));
      end
    endfunction

    local function void check_pins(obs_t o);
      string msg;
      checks++;
      if (o.out_vec !== model.out_pins) begin
        for (int k = 0; k < NOUT; k++) begin
          if (o.out_vec[k] !== model.out_pins[k])
            error($sformatf("out_o[%0d]: expected %h got %h", k, model.out_pins[k], o.out_vec[k]));
        end
      end else begin
        for (int k = 0; k < NOUT; k++) if (o.out_vec[k] != prev_out[k]) out_changes++;
      end
      prev_out = o.out_vec;
      checks++;
      if (o.fault !== model.fault_pin())
        error($sformatf("fault_o: expected %b got %b", model.fault_pin(), o.fault));
      if (o.fault === 1'b1) fault_cycles++;
      checks++;
      if (!fault_allowed && (o.fault !== 1'b0 || model.fault_pin()))
        error("fault_o high outside a deliberate upset");
      checks++;
      if (o.cause !== model.cause)
        error($sformatf("fault_cause_o: expected %b got %b", model.cause, o.cause));
      checks++;
      if (o.cfg_ack !== (model.sw_state == ST_ACK))
        error($sformatf(
              "cfg_ack_o: expected %b got %b (switch cycle %0d)",
              model.sw_state == ST_ACK,
              o.cfg_ack,
              cyc - model.cap_cycle
              ));
      checks++;
      msg = ack_meter.observe(cyc, o.cfg_ack === 1'b1 && !prev_ack);
      if (msg != "") error($sformatf("cfg_ack_o latency target missed: %s", msg));
      prev_ack = o.cfg_ack === 1'b1;
      checks++;
      if (o.prog_err !== model.prog_err)
        error($sformatf("prog_err_o: expected %b got %b", model.prog_err, o.prog_err));
      if (o.prog_err === 1'b1) prog_err_pulses++;
    endfunction

    // Every output of cycle c against the model's prediction for it.
    function void check(longint c, obs_t o);
      cyc = c;
      cycle_meter.advance(c);
      check_retirement(o);
      check_pins(o);
      while (model.problems.size() > 0)
      error($sformatf("bench model: %s", model.problems.pop_front()));
    endfunction

    function int unsigned retirements_since(longint from_cycle);
      int unsigned n;
      n = 0;
      foreach (ret_log[i]) if (ret_log[i].cycle >= from_cycle) n++;
      return n;
    endfunction

    // Last observed retirement of pc at or after from_cycle; returns 0 if none.
    function bit find_retire(int pc, longint from_cycle, output retire_log_t entry);
      bit found;
      found = 1'b0;
      foreach (ret_log[i]) begin
        if (ret_log[i].pc == pc && ret_log[i].cycle >= from_cycle) begin
          entry = ret_log[i];
          found = 1'b1;
        end
      end
      return found;
    endfunction

    // First observed retirement of pc at or after from_cycle.
    function bit find_first_retire(int pc, longint from_cycle, output retire_log_t entry);
      foreach (ret_log[i]) begin
        if (ret_log[i].pc == pc && ret_log[i].cycle >= from_cycle) begin
          entry = ret_log[i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Hand-computed value of a retirement, a check independent of the model.
    function void expect_retired(int pc, int wa, data_t wd, longint from_cycle, string what);
      retire_log_t entry;
      checks++;
      if (!find_retire(pc, from_cycle, entry)) begin
        error($sformatf("%s: no retirement of pc %0d since cycle %0d", what, pc, from_cycle));
      end else if (entry.wa != wa || entry.wd !== wd) begin
        error($sformatf(
              "%s: pc %0d retired wa %0d wd %h, hand value wa %0d wd %h",
              what,
              pc,
              entry.wa,
              entry.wd,
              wa,
              wd
              ));
      end
    endfunction

    // Both targets over this run. A random run must measure both; a miss or
    // an unmeasured target fails the run.
    function void report_targets();
      bit ret_met;
      bit ack_met;
      string ret_verdict;
      string ack_verdict;
      ret_met = cycle_meter.measured > 0 && cycle_meter.exact == cycle_meter.measured;
      ack_met = ack_meter.switches > 0 && ack_meter.on_time == ack_meter.switches &&
          ack_meter.worst <= ACK_LATENCY;
      ret_verdict = "met";
      ack_verdict = "met";
      if (!ret_met) ret_verdict = "MISSED";
      if (!ack_met) ack_verdict = "MISSED";
      if (targets_required) begin
        $display(
            "TARGET echo_check_top retirement cycle: %0d of %0d retirements exactly s + (n-1) + %0d + %0d*B, %s (%s) (make test)",
            cycle_meter.exact, cycle_meter.measured, FILL_LATENCY, BRANCH_PENALTY, ret_verdict,
            run_name);
        $display(
            "TARGET echo_check_top cfg_ack_o latency: worst %0d cycles over %0d switches, required <= %0d, %s (%s) (make test)",
            ack_meter.worst, ack_meter.switches, ACK_LATENCY, ack_verdict, run_name);
        expect_true(ret_met, "retirement-cycle target not met or not measured");
        expect_true(ack_met, "cfg_ack_o latency target not met or not measured");
      end else begin
        $display(
            "SUMMARY retirement cycle exact on %0d of %0d; cfg_ack_o worst %0d over %0d switches",
            cycle_meter.exact, cycle_meter.measured, ack_meter.worst, ack_meter.switches);
        expect_true(cycle_meter.exact == cycle_meter.measured, "retirement-cycle target missed");
        expect_true(ack_meter.on_time == ack_meter.switches, "cfg_ack_o latency target missed");
      end
    endfunction

    function void final_report(longint cycles);
      string run;
      run = run_name;
      report_targets();
      $display(
          "SUMMARY %s: cycles %0d checks %0d retirements checked %0d (match %0d) switches %0d (aborted by reset %0d)",
          run, cycles, checks, ret_checked, ret_match, ack_meter.switches, ack_meter.aborted);
      $display(
          "SUMMARY %s: out_o changes checked %0d prog_err_o pulses %0d resets in operation %0d fault cycles %0d",
          run, out_changes, prog_err_pulses, resets_in_operation, fault_cycles);
      cov.report();
      finish($sformatf(" (%s)", run));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Environment: driver, monitors, model, scoreboard and the cycle loop
  // ---------------------------------------------------------------------------
  class ec_env;
    virtual ec_top_if vif;
    ec_cover cov;
    ec_model model;
    ec_driver drv;
    ec_pin_monitor pin_mon;
    ec_retire_monitor retire_mon;
    ec_scoreboard sb;
    ec_rng rng;
    stim_t stim;
    obs_t last_obs;
    ec_pkg::in_vec_t prev_in;
    in_mode_e in_mode;
    longint cyc;
    longint watchdog_limit;
    bit check_enable;
    bit req_assert_reset;
    bit req_release_reset;
    bit rst_low_prev;
    string run_name;
    // Program writes stay on the pins in reset cycles (the reset_write test);
    // by default the bench lowers every request while the block is in reset.
    bit writes_in_reset;

    string cov_keys[] = '{
        "switch_with_clear",
        "switch_without_clear",
        "switch_to_bank0",
        "switch_to_bank1",
        "switch_during_branch_resolve",
        "switch_during_program_load",
        "write_dropped_active_bank",
        "write_dropped_pending_bank",
        "reset_in_operation",
        "reset_with_out_not_safe",
        "valid_dropped_before_ack",
        "released_request_high_again_at_ack",
        "fields_changed_while_pending",
        "valid_reraised_immediately",
        "taken_branch",
        "branch_to_self",
        "bypass_p3",
        "bypass_p2",
        "bypass_rt_same_cycle_write",
        "read_in_addr",
        "write_in_addr",
        "write_out_addr",
        "out_write_in_squashed_slot",
        "fault_and_recovery"
    };

    function new(virtual ec_top_if vif_in, int unsigned seed, string name);
      vif = vif_in;
      run_name = name;
      cov = new();
      model = new(cov);
      drv = new(vif);
      pin_mon = new(vif);
      retire_mon = new(vif);
      sb = new(model, cov);
      sb.run_name = name;
      rng = new(seed);
      in_mode = IN_RANDOM;
      cyc = 0;
      watchdog_limit = 2000;
      check_enable = 1'b0;
      stim.cfg_req = '0;
      stim.prog_req = '0;
      stim.in_vec = '0;
      prev_in = '0;
      foreach (cov_keys[i]) cov.declare(cov_keys[i]);
    endfunction

    // Every input port changes in every cycle; small values and zero are
    // frequent so that IN reads often give a zero result and branch.
    function ec_pkg::in_vec_t make_inputs();
      ec_pkg::in_vec_t v;
      for (int k = 0; k < NIN; k++) begin
        if (in_mode == IN_COUNTER) begin
          v[k] = data_t'(16'h1000 * (k + 1)) + data_t'(cyc[11:0]) + 16'h1;
        end else begin
          case (rng.below(
              8
          ))
            0, 1: v[k] = '0;
            2, 3: v[k] = data_t'(rng.below(4));
            4: v[k] = 16'hFFFF;
            default: v[k] = data_t'(rng.next());
          endcase
          if (v[k] == prev_in[k]) v[k] = v[k] ^ 16'h0001;
        end
      end
      prev_in = v;
      return v;
    endfunction

    // One clock cycle: sample and check this cycle, drive its inputs, step
    // the model to the next cycle.
    task tick();
      obs_t o;
      bit   low_now;
      bit   in_reset;
      @(negedge vif.clk);
      retire_mon.sample(o);
      pin_mon.sample(o);
      last_obs = o;
      if (check_enable) sb.check(cyc, o);
      stim.in_vec = make_inputs();
      low_now = vif.rst_ni == 1'b0 || req_assert_reset;
      in_reset = low_now || rst_low_prev;
      if (in_reset) begin
        stim.cfg_req.valid = 1'b0;
        if (!writes_in_reset) stim.prog_req.valid = 1'b0;
      end
      drv.drive(stim);
      if (req_assert_reset && !rst_low_prev) cov_reset_state();
      if (req_assert_reset && model.started) begin
        sb.resets_in_operation++;
        cov.hit("reset_in_operation");
        if (model.sw_state != ST_IDLE) cov.hit("reset_during_switch");
        if (vif.out_vec != TB_SAFE_OUT) cov.hit("reset_with_out_not_safe");
      end
      model.step(cyc, stim, in_reset);
      if (in_reset) sb.reset_seen();
      else if (model.captured_now) sb.switch_captured(cyc);
      rst_low_prev = low_now;
      if (req_assert_reset) begin
        bit safe_same_step;
        req_assert_reset = 1'b0;
        drv.assert_reset_now(safe_same_step);
        sb.expect_true(safe_same_step, $sformatf(
                       "out_o %h not SAFE_OUT in the time step of the reset assertion", vif.out_vec
                       ));
      end else if (req_release_reset) begin
        req_release_reset = 1'b0;
        drv.release_reset_now();
      end
      stim.prog_req.valid = 1'b0;
      cyc++;
      if (cyc > watchdog_limit) begin
        sb.error($sformatf("watchdog: %0d cycles without finishing", cyc));
        finish();
      end
    endtask

    // The switch state of the cycle in which a reset from operation asserts.
    function void cov_reset_state();
      case (model.sw_state)
        ST_DRAIN: cov.sample_reset(RESET_DRAIN);
        ST_LOAD:  cov.sample_reset(RESET_LOAD);
        ST_ACK:   cov.sample_reset(RESET_ACK);
        default:  cov.sample_reset(model.started ? RESET_IDLE_RUNNING : RESET_IDLE_HALTED);
      endcase
    endfunction

    task run_cycles(int n);
      repeat (n) tick();
    endtask

    // Reset for hold cycles; returns with the synchronizer released, so the
    // next cycle is the first one the block acts on.
    task reset_pulse(int hold);
      req_assert_reset = 1'b1;
      hold_and_release(hold);
    endtask

    // The cycles of a reset that this cycle asserts (req_assert_reset) or
    // that already fell in it: hold cycles low, rst_ni released in the last
    // of them, then the second release cycle.
    task hold_and_release(int hold);
      tick();
      repeat (hold - 1) tick();
      req_release_reset = 1'b1;
      tick();
      tick();
    endtask

    // Power on from random state: reset asserted before the first edge, so
    // the flops leave their random values through their asynchronous reset.
    task power_on();
      drv.set_reset(1'b0);
      drv.drive(stim);
      #2;
      drv.set_reset(1'b1);
      rst_low_prev = 1'b1;
      check_enable = 1'b1;
      tick();
      repeat (rng.range(0, 3)) tick();
      req_release_reset = 1'b1;
      tick();
      tick();
    endtask

    task write_word(bit bank, int addr, instr_t data);
      stim.prog_req = '{valid: 1'b1, bank: bank, addr: 6'(addr), data: data};
      tick();
    endtask

    task load_bank(bit bank, instr_t prog[PROG_WORDS]);
      for (int a = 0; a < PROG_WORDS; a++) write_word(bank, a, prog[a]);
    endtask

    // A well-formed switch: valid held hold cycles past the acknowledge.
    task switch_to(bit bank, int entry, bit clear, int hold = 0);
      int guard;
      guard = 0;
      while (model.sw_state != ST_IDLE && guard < 50) begin
        stim.cfg_req.valid = 1'b0;
        tick();
        guard++;
      end
      stim.cfg_req = '{valid: 1'b1, bank: bank, entry_pc: 6'(entry), clear: clear};
      tick();
      guard = 0;
      while (model.sw_state != ST_ACK && guard < 20) begin
        tick();
        guard++;
      end
      repeat (hold) tick();
      stim.cfg_req.valid = 1'b0;
      tick();
    endtask

    function void finish();
      sb.final_report(cyc);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Random test: program loads, switches, bad input and resets at random
  // ---------------------------------------------------------------------------
  class ec_random_test;
    ec_env env;
    ec_knobs knobs;
    ec_rng rng;
    ec_prog_gen gen;
    ec_switch_item item;
    longint n_cycles;
    // Handshake.
    bit hs_active;
    longint ready_cycle;
    int align_wait;
    // Program loader.
    bit ld_active;
    bit ld_bank;
    int ld_idx;
    int ld_gap_pct;
    instr_t ld_prog[PROG_WORDS];
    int initial_loads;
    // Resets.
    longint reset_at[$];

    function new(ec_env env_in, int unsigned seed, ec_knobs knobs_in);
      env   = env_in;
      knobs = knobs_in;
      rng   = new(seed ^ 32'h5EED_0001);
      gen   = new(rng, seed ^ 32'h0BAD_CAFE, knobs);
      item  = new();
      item.srandom(seed ^ 32'h1234_5678);
      item.set_knobs(knobs);
      n_cycles = knobs.cycles;
      env.watchdog_limit = n_cycles + 5000;
      for (int i = 0; i < knobs.resets; i++)
        reset_at.push_back(longint'(rng.range(3000, int'(n_cycles) - 1000)));
      reset_at.sort();
      initial_loads = 0;
    endfunction

    local function void start_load(bit bank);
      if (!gen.gen_program(ld_prog)) env.sb.error("program profile randomize failed");
      ld_active = 1'b1;
      ld_bank = bank;
      ld_idx = 0;
      ld_gap_pct = rng.range(0, 40);
      env.cov.hit("program_load_started");
    endfunction

    local function void new_item();
      if (item.randomize() == 0) env.sb.error("switch item randomize failed");
      ready_cycle = env.cyc + longint'(item.gap);
      align_wait  = 0;
    endfunction

    local function ec_pkg::cfg_req_t random_fields(bit valid);
      ec_pkg::cfg_req_t r;
      r.valid = valid;
      r.bank = rng.percent(50);
      r.entry_pc = 6'(rng.below(64));
      r.clear = rng.percent(50);
      return r;
    endfunction

    local function void plan_request();
      bit target_bank;
      // Idle pins carry random fields with valid low now and then.
      env.stim.cfg_req = rng.percent(20) ? random_fields(1'b0) : '0;
      if (env.model.sw_state != ST_IDLE || env.cyc < ready_cycle) return;
      target_bank = item.bank;
      if (!env.model.bank_ready(target_bank)) target_bank = !target_bank;
      if (!env.model.bank_ready(target_bank)) return;
      if (item.align_branch && align_wait < 100 && !env.model.br_at(
              env.cyc, int'(item.align_offset)
          )) begin
        align_wait++;
        return;
      end
      env.stim.cfg_req = '{
          valid: 1'b1,
          bank: target_bank,
          entry_pc: item.entry_pc,
          clear: item.clear
      };
      hs_active = 1'b1;
      if (ld_active) begin
        env.cov.hit("switch_during_program_load");
        if (ld_bank == target_bank) env.cov.hit("switch_to_bank_under_load");
      end
    endfunction

    // The cfg_req_i pins of this cycle: a well-formed four-phase handshake,
    // or one with its fields changing and its valid falling early, for good
    // or for one cycle only (valid high again before the ack).
    local function void plan_handshake();
      int k;
      bit bounced;
      if (!hs_active) begin
        plan_request();
        return;
      end
      k = int'(env.cyc - env.model.cap_cycle);
      bounced = item.drop_early && item.bounce;
      case (env.model.sw_state)
        ST_DRAIN, ST_LOAD: begin
          if (bounced) env.stim.cfg_req.valid = k != int'(item.drop_cycle);
          else env.stim.cfg_req.valid = !(item.drop_early && k >= int'(item.drop_cycle));
          if (item.mutate) env.stim.cfg_req = random_fields(env.stim.cfg_req.valid);
        end
        ST_ACK: begin
          if (bounced) env.stim.cfg_req.valid = 1'b1;
          else
            env.stim.cfg_req.valid = !item.drop_early && (k - ACK_LATENCY) < int'(item.hold_cycles);
          if (item.mutate) env.stim.cfg_req = random_fields(env.stim.cfg_req.valid);
        end
        default: begin
          hs_active = 1'b0;
          new_item();
          // A requester that bounced keeps valid high: a new request at once.
          if (bounced) begin
            ready_cycle = env.cyc;
            align_wait  = 100;
          end
          plan_request();
        end
      endcase
    endfunction

    // The prog_req_i pins of this cycle: loader words and bad writes.
    local function void plan_writes();
      env.stim.prog_req = '0;
      if (env.model.pending() && rng.percent(knobs.pending_write_pct)) begin
        env.stim.prog_req = '{
            valid: 1'b1,
            bank: env.model.cap_bank,
            addr: 6'(rng.below(64)),
            data: instr_t'(rng.next())
        };
        return;
      end
      if (env.model.started && rng.per_mille(knobs.bad_write_pm)) begin
        env.stim.prog_req = '{
            valid: 1'b1,
            bank: env.model.bank,
            addr: 6'(rng.below(64)),
            data: instr_t'(rng.next())
        };
        return;
      end
      if (!ld_active) begin
        if (initial_loads < 2) begin
          start_load(1'(initial_loads));
          initial_loads++;
        end else if (rng.per_mille(knobs.reload_pm)) begin
          start_load(env.model.started ? !env.model.bank : 1'(rng.below(2)));
        end
      end
      if (ld_active && !rng.percent(ld_gap_pct)) begin
        env.stim.prog_req = '{
            valid: 1'b1,
            bank: ld_bank,
            addr: 6'(ld_idx),
            data: ld_prog[ld_idx]
        };
        ld_idx++;
        if (ld_idx == PROG_WORDS) begin
          ld_active = 1'b0;
          env.cov.hit("program_load_completed");
        end
      end
    endfunction

    task run();
      $display("random knobs: %s", knobs.describe());
      env.power_on();
      hs_active = 1'b0;
      new_item();
      while (env.cyc < n_cycles) begin
        if (reset_at.size() > 0 && env.cyc >= reset_at[0]) begin
          void'(reset_at.pop_front());
          env.stim.cfg_req = '0;
          env.reset_pulse(rng.range(1, 4));
          hs_active = 1'b0;
          ld_active = 1'b0;
          new_item();
          ready_cycle = env.cyc + longint'(rng.range(0, 6));
          continue;
        end
        plan_handshake();
        plan_writes();
        env.tick();
      end
      // Wind down: finish the handshake in flight, then let the engine run.
      while (env.model.sw_state != ST_IDLE || env.stim.cfg_req.valid) begin
        env.stim.cfg_req.valid = 1'b0;
        env.tick();
      end
      env.run_cycles(40);
      check_covers();
    endtask

    // Cover points this run's knobs must reach; a knob set to zero drops
    // the points it alone produces.
    function void check_covers();
      string keys[$];
      keys = '{
          "switch_with_clear",
          "switch_without_clear",
          "switch_to_bank0",
          "switch_to_bank1",
          "switch_during_program_load",
          "write_dropped_pending_bank",
          "taken_branch",
          "bypass_p3",
          "bypass_p2",
          "bypass_rt_same_cycle_write",
          "read_in_addr",
          "write_in_addr",
          "write_out_addr",
          "out_write_in_squashed_slot"
      };
      if (knobs.align_pct > 0) keys.push_back("switch_during_branch_resolve");
      if (knobs.bad_write_pm > 0) keys.push_back("write_dropped_active_bank");
      if (knobs.resets > 0) keys.push_back("reset_in_operation");
      if (knobs.resets > 0) keys.push_back("reset_with_out_not_safe");
      if (knobs.drop_pct > 0) keys.push_back("valid_dropped_before_ack");
      if (knobs.drop_pct > 0 && knobs.bounce_pct > 0)
        keys.push_back("released_request_high_again_at_ack");
      if (knobs.violate_pct > 0) keys.push_back("fields_changed_while_pending");
      foreach (keys[i])
      env.sb.expect_true(env.cov.get(keys[i]) > 0, $sformatf("cover point %s never hit", keys[i]));
    endfunction
  endclass

endpackage
