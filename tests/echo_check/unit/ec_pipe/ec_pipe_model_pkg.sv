// Reference model for the ec_pipe unit bench: the unpipelined machine (sy-S)
// with its own PC, bank, register file and ALU, and a fetch schedule taken
// from the specification's timing that predicts the cycle of each retirement.
package ec_pipe_model_pkg;

  localparam int unsigned NUM_FUNCS = 16;
  localparam int unsigned MAX_BYPASS_DISTANCE = 3;

  // One fetch the timing rules predict: an EX cycle with fetch running and
  // EX not squashed, and the input sample the slot saw in that cycle.
  typedef struct {
    int unsigned     cycle;
    ec_pkg::in_vec_t in_sample;
    bit              in_segment;  // fetched in a stop-free segment from an empty pipe
  } fetch_t;

  // A retired instruction as the machine computes it.
  typedef struct {
    int unsigned   fetch_cycle;
    ec_pkg::pc_t   pc;
    ec_pkg::addr_t wa;
    ec_pkg::addr_t ra;
    ec_pkg::data_t wd;
    ec_pkg::data_t in_operand;
    bit            reads_in;
    bit            taken;
  } retirement_t;

  typedef struct {
    int unsigned bypass[MAX_BYPASS_DISTANCE+1];  // by stage distance: 1 P3, 2 P2, 3 RT
    int unsigned bypass_two_writers;  // newest of two matching writers chosen
    int unsigned in_reads;
    int unsigned in_writes;
    int unsigned in_write_then_read;  // IN read within three fetches of a write to it
    int unsigned out_reads;
    int unsigned out_writes;
    int unsigned taken;
    int unsigned taken_to_self;
    int unsigned taken_to_next;
    int unsigned squashed_slots;
    int unsigned squashed_out_writes;
    int unsigned stop_cycles_with_slots;
    int unsigned loads_with_clear;
    int unsigned loads_without_clear;
    int unsigned resets;
    int unsigned resets_with_slots;
    int unsigned funcs[NUM_FUNCS];
  } hit_counts_t;

  class ec_pipe_model;
    // Architectural state of the specification machine.
    ec_pkg::pc_t pc;
    logic bank;
    ec_pkg::data_t regs[ec_pkg::RF_DEPTH];
    ec_pkg::instr_t mem[ec_pkg::NBANKS][ec_pkg::PROG_DEPTH];
    ec_pkg::ec_cfg_t cfg;
    // BR: a taken branch sits there in the cycle after a retirement whose
    // result is zero; nothing else puts one there.
    local bit br_taken;
    local bit retired_taken;  // this cycle's retirement had a zero result

    // Fetch schedule: fetched, not yet retired or squashed, oldest first.
    fetch_t in_flight[$];
    int unsigned first_fetch_cycle;  // no fetch before (redirect or load)

    // Closed form of the cycle count, counted from each fetch start.
    bit segment_open;
    int unsigned segment_start;
    int unsigned segment_count;
    int unsigned segment_taken;
    int unsigned formula_checked;
    int unsigned formula_errors;
    int unsigned segments;

    // Recent retirements, newest first, for the bypass hits.
    retirement_t history[$];
    hit_counts_t hits;

    function new(ec_pkg::ec_cfg_t cfg_in);
      cfg = cfg_in;
      clear_cover();
      formula_checked = 0;
      formula_errors = 0;
      segments = 0;
      foreach (mem[b, a]) mem[b][a] = '0;
      reset();
    endfunction

    function void clear_cover();
      foreach (hits.bypass[idx]) hits.bypass[idx] = 0;
      foreach (hits.funcs[idx]) hits.funcs[idx] = 0;
      hits.bypass_two_writers = 0;
      hits.in_reads = 0;
      hits.in_writes = 0;
      hits.in_write_then_read = 0;
      hits.out_reads = 0;
      hits.out_writes = 0;
      hits.taken = 0;
      hits.taken_to_self = 0;
      hits.taken_to_next = 0;
      hits.squashed_slots = 0;
      hits.squashed_out_writes = 0;
      hits.stop_cycles_with_slots = 0;
      hits.loads_with_clear = 0;
      hits.loads_without_clear = 0;
      hits.resets = 0;
      hits.resets_with_slots = 0;
    endfunction

    // -------------------------------------------------------------------------
    // The ALU table, bit by bit.
    // -------------------------------------------------------------------------
    static function ec_pkg::data_t simm_of(ec_pkg::imm_t imm);
      ec_pkg::data_t value;
      for (int bit_idx = 0; bit_idx < ec_pkg::DATA_W; bit_idx++) begin
        value[bit_idx] = (bit_idx < ec_pkg::IMM_W) ? imm[bit_idx] : imm[ec_pkg::IMM_W-1];
      end
      return value;
    endfunction

    static function bit signed_less(ec_pkg::data_t left, ec_pkg::data_t right);
      if (left[ec_pkg::DATA_W-1] != right[ec_pkg::DATA_W-1]) return left[ec_pkg::DATA_W-1];
      return left < right;
    endfunction

    static function ec_pkg::data_t alu(int unsigned func, ec_pkg::data_t operand,
                                       ec_pkg::imm_t imm);
      ec_pkg::data_t simm;
      ec_pkg::data_t result;
      int unsigned   shamt;
      simm   = simm_of(imm);
      shamt  = int'(imm[3:0]);
      result = '0;
      case (func)
        0: result = operand + simm;
        1: result = operand - simm;
        2: result = simm - operand;
        3: result = operand & simm;
        4: result = operand | simm;
        5: result = operand ^ simm;
        6: begin
          for (int bit_idx = 0; bit_idx < ec_pkg::DATA_W; bit_idx++) begin
            result[bit_idx] = (bit_idx >= shamt) ? operand[bit_idx-shamt] : 1'b0;
          end
        end
        7: begin
          for (int bit_idx = 0; bit_idx < ec_pkg::DATA_W; bit_idx++) begin
            result[bit_idx] = (bit_idx + shamt < ec_pkg::DATA_W) ? operand[bit_idx+shamt] : 1'b0;
          end
        end
        8: begin
          // Arithmetic: the sign bit fills from the left.
          for (int bit_idx = 0; bit_idx < ec_pkg::DATA_W; bit_idx++) begin
            result[bit_idx] = (bit_idx + shamt < ec_pkg::DATA_W) ?
                operand[bit_idx+shamt] : operand[ec_pkg::DATA_W-1];
          end
        end
        9: result = simm;
        10: result = {imm, operand[3:0]};
        11: result = signed_less(operand, simm) ? 16'd1 : 16'd0;
        12: result = (operand < simm) ? 16'd1 : 16'd0;
        13: result = signed_less(operand, simm) ? operand : simm;
        14: result = signed_less(simm, operand) ? operand : simm;
        15: result = {15'd0, operand[shamt]};
        default: result = '0;
      endcase
      return result;
    endfunction

    // -------------------------------------------------------------------------
    // Address map
    // -------------------------------------------------------------------------
    static function bit addr_is_in(ec_pkg::addr_t addr);
      return addr >= 16 && addr < 24;
    endfunction

    static function bit addr_is_out(ec_pkg::addr_t addr);
      return addr >= 24;
    endfunction

    // Register file entry of an R or OUT address: R0-R15 at 0-15, OUT0-7 at 16-23.
    static function int unsigned entry_of(ec_pkg::addr_t addr);
      return addr_is_out(addr) ? int'(addr) - 8 : int'(addr);
    endfunction

    function ec_pkg::data_t reset_value(int unsigned entry);
      return (entry < ec_pkg::NREGS) ? 16'h0000 : cfg.safe_out[entry-ec_pkg::NREGS];
    endfunction

    function void clear_regs();
      for (int unsigned entry = 0; entry < ec_pkg::RF_DEPTH; entry++) begin
        regs[entry] = reset_value(entry);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Reset, load, program store
    // -------------------------------------------------------------------------
    function void reset();
      pc = '0;
      bank = 1'b0;
      br_taken = 1'b0;
      retired_taken = 1'b0;
      clear_regs();
      in_flight.delete();
      history.delete();
      first_fetch_cycle = 0;
      segment_open = 1'b0;
    endfunction

    function void write_word(bit to_bank, int unsigned addr, ec_pkg::instr_t word);
      mem[to_bank][addr] = word;
    endfunction

    function bit pipe_empty();
      return in_flight.size() == 0;
    endfunction

    // A load at the edge that ends cycle 'cycle'; the pipe must be empty.
    function void load(int unsigned cycle, ec_pkg::pc_t load_pc, bit load_bank, bit clear);
      pc   = load_pc;
      bank = load_bank;
      if (clear) begin
        clear_regs();
        hits.loads_with_clear++;
      end else begin
        hits.loads_without_clear++;
      end
      history.delete();
      first_fetch_cycle = cycle + 1;
      segment_open = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // Fetch schedule
    // -------------------------------------------------------------------------
    // Called once per cycle with the cycle's fetch stop and input sample,
    // before the retirement of that cycle is taken.
    function void begin_cycle(int unsigned cycle, bit fetch_stop, ec_pkg::in_vec_t in_sample);
      fetch_t fetch;
      // Last cycle's retirement moves on to BR, whatever fetch does now.
      br_taken = retired_taken;
      retired_taken = 1'b0;
      if (fetch_stop) begin
        segment_open = 1'b0;
        if (in_flight.size() != 0) hits.stop_cycles_with_slots++;
        return;
      end
      if (cycle < first_fetch_cycle) return;
      // A fetch start from an empty pipe opens a segment for the closed form.
      if (!segment_open && in_flight.size() == 0) begin
        segment_open  = 1'b1;
        segment_start = cycle;
        segment_count = 0;
        segment_taken = 0;
        segments++;
      end
      fetch.cycle = cycle;
      fetch.in_sample = in_sample;
      fetch.in_segment = segment_open;
      in_flight.push_back(fetch);
    endfunction

    // BR holds a taken branch in the cycle begin_cycle was last called for.
    function bit br_holds_taken();
      return br_taken;
    endfunction

    // The oldest fetch retires FILL_LATENCY cycles after its EX cycle.
    function bit retires_in(int unsigned cycle);
      return in_flight.size() != 0 && in_flight[0].cycle + ec_pkg::FILL_LATENCY == cycle;
    endfunction

    // A fetch left behind its retirement cycle means the schedule is broken.
    function bit schedule_broken(int unsigned cycle);
      return in_flight.size() != 0 && in_flight[0].cycle + ec_pkg::FILL_LATENCY < cycle;
    endfunction

    // -------------------------------------------------------------------------
    // One step of the specification machine, in the retirement cycle.
    // -------------------------------------------------------------------------
    function retirement_t retire(int unsigned cycle);
      fetch_t fetch;
      ec_pkg::instr_fields_t fields;
      retirement_t step;
      ec_pkg::data_t operand;
      int unsigned expected_cycle;
      fetch = in_flight.pop_front();
      fields = ec_pkg::decode(mem[bank][pc]);
      step.fetch_cycle = fetch.cycle;
      step.pc = pc;
      step.wa = fields.wa;
      step.ra = fields.ra;
      step.reads_in = addr_is_in(fields.ra);
      step.in_operand = step.reads_in ? fetch.in_sample[int'(fields.ra)-16] : '0;
      operand = step.reads_in ? step.in_operand : regs[entry_of(fields.ra)];
      step.wd = alu(int'(fields.func), operand, fields.imm);
      step.taken = step.wd == '0;
      retired_taken = step.taken;
      update_cover(step, fields);
      if (!addr_is_in(fields.wa)) regs[entry_of(fields.wa)] = step.wd;
      pc = step.taken ? fields.target : pc + ec_pkg::pc_t'(1);
      if (fetch.in_segment) begin
        segment_count++;
        expected_cycle = segment_start + (segment_count - 1) + ec_pkg::FILL_LATENCY +
            ec_pkg::BRANCH_PENALTY * segment_taken;
        formula_checked++;
        if (expected_cycle != cycle) formula_errors++;
        if (step.taken) segment_taken++;
      end
      if (step.taken) begin
        // The four younger slots are squashed; they held the fall-through
        // words after the branch. The target is fetched two cycles on.
        for (int slot = 0; slot < in_flight.size(); slot++) begin
          hits.squashed_slots++;
          if (addr_is_out(ec_pkg::decode(mem[bank][step.pc+ec_pkg::pc_t'(slot+1)]).wa)) begin
            hits.squashed_out_writes++;
          end
        end
        in_flight.delete();
        first_fetch_cycle = cycle + 2;
      end
      history.push_front(step);
      if (history.size() > MAX_BYPASS_DISTANCE) void'(history.pop_back());
      return step;
    endfunction

    function void update_cover(retirement_t step, ec_pkg::instr_fields_t fields);
      int unsigned writer_count;
      hits.funcs[int'(fields.func)]++;
      if (step.reads_in) hits.in_reads++;
      if (addr_is_in(step.wa)) hits.in_writes++;
      if (addr_is_out(step.ra)) hits.out_reads++;
      if (addr_is_out(step.wa)) hits.out_writes++;
      if (step.taken) begin
        hits.taken++;
        if (fields.target == step.pc) hits.taken_to_self++;
        if (fields.target == step.pc + ec_pkg::pc_t'(1)) hits.taken_to_next++;
      end
      // Writers of the operand still in P3, P2 or RT when this one was in EX.
      writer_count = 0;
      foreach (history[idx]) begin
        if (step.fetch_cycle - history[idx].fetch_cycle <= MAX_BYPASS_DISTANCE &&
            history[idx].wa == step.ra) begin
          if (step.reads_in) begin
            if (writer_count == 0) hits.in_write_then_read++;
            writer_count++;
          end else begin
            if (writer_count == 0) hits.bypass[step.fetch_cycle-history[idx].fetch_cycle]++;
            else if (writer_count == 1) hits.bypass_two_writers++;
            writer_count++;
          end
        end
      end
    endfunction
  endclass

endpackage
