// Encoder waveform generator of the qei benches: raw A, B and Z levels, one
// a clock, from a plan of quadrature steps, glitches, index pulses and phase
// errors, with a ledger of what was meant (legal steps, glitches, errors).
package qei_tb_enc_pkg;

  // Raw pin levels of one clock (before the block's inversion and swap).
  typedef struct packed {
    logic a;
    logic b;
    logic z;
  } pins_t;

  // What one pushed clock means for the targets.
  typedef enum logic [2:0] {
    MARK_NONE,
    MARK_STEP,         // first clock of a legal step (A or B changed)
    MARK_GLITCH,       // first clock of a glitch shorter than the filter
    MARK_LONG_GLITCH,  // first clock of a pulse at least as long as the filter
    MARK_PHASE_ERROR   // first clock of A and B changing together
  } mark_t;

  typedef struct packed {
    pins_t pins;
    mark_t mark;
    logic  in_spec;  // the clock belongs to a stretch that meets the targets' timing
    logic  forward;  // for MARK_STEP: the step's direction
  } slot_t;

  // Quadrature phase to (A, B): forward walks 0, 1, 2, 3 (A leads B).
  function automatic logic [1:0] phase_ab(logic [1:0] phase);
    case (phase)
      2'd0: return 2'b00;
      2'd1: return 2'b10;
      2'd2: return 2'b11;
      default: return 2'b01;
    endcase
  endfunction

  class qei_enc_gen;
    // Filter span N x P of the block as programmed: a state that lasts at
    // least span + 2 clocks must count, a pulse shorter than span must not.
    int unsigned span;
    // Clocks of the slowest and fastest in-spec dwell for random motion.
    int unsigned dwell_max;
    // Counts per revolution (steps between index pulses) and the phase at
    // which the index is centred.
    int unsigned steps_per_rev;
    int unsigned index_step;
    int unsigned index_width_kind;  // 0 inside one state .. 4 too short, see index_pins
    bit index_enabled;

    // Current physical state.
    logic [1:0] phase;
    int unsigned angle;  // steps modulo steps_per_rev
    logic z_level;

    slot_t queue[$];

    // Ledger over everything pushed so far.
    longint unsigned legal_steps;
    longint unsigned in_spec_steps;
    longint unsigned short_glitches;
    longint unsigned long_glitches;
    longint unsigned phase_errors;
    longint unsigned index_pulses;
    longint unsigned reversals;
    protected bit last_forward;

    function new(int unsigned span_in);
      span = span_in;
      dwell_max = 4 * span_in + 40;
      steps_per_rev = 64;
      index_step = 0;
      index_width_kind = 1;
      index_enabled = 1'b0;
      phase = 2'($urandom_range(0, 3));
      angle = 0;
      z_level = 1'b0;
      legal_steps = 0;
      in_spec_steps = 0;
      short_glitches = 0;
      long_glitches = 0;
      phase_errors = 0;
      index_pulses = 0;
      reversals = 0;
      last_forward = 1'b1;
    endfunction

    function int unsigned min_dwell();
      return span + 2;
    endfunction

    function pins_t current_pins();
      pins_t pins;
      {pins.a, pins.b} = phase_ab(phase);
      pins.z = z_level;
      return pins;
    endfunction

    protected function void push(pins_t pins, mark_t mark, bit in_spec, bit forward = 1'b0);
      slot_t slot;
      slot.pins = pins;
      slot.mark = mark;
      slot.in_spec = in_spec;
      slot.forward = forward;
      queue.push_back(slot);
    endfunction

    // Holds the present levels for cycles clocks.
    function void hold(int unsigned cycles, bit in_spec = 1'b1);
      for (int unsigned idx = 0; idx < cycles; idx++) push(current_pins(), MARK_NONE, in_spec);
    endfunction

    // One clock popped for the pins; an empty plan holds the last levels.
    function slot_t pop();
      slot_t slot;
      if (queue.size() == 0) begin
        slot.pins = current_pins();
        slot.mark = MARK_NONE;
        slot.in_spec = 1'b1;
        slot.forward = 1'b0;
        return slot;
      end
      return queue.pop_front();
    endfunction

    function int unsigned pending();
      return queue.size();
    endfunction

    // Where the index pulse sits in the state that holds it: 0 inside the
    // state, 1 the whole state, 2 two states across an edge, 3 a whole
    // cycle of four states, 4 shorter than the filter (never seen).
    protected function bit index_here(int unsigned offset, int unsigned dwell, int signed rel);
      case (index_width_kind)
        0: return rel == 0 && offset >= dwell / 4 && offset < dwell - dwell / 4;
        1: return rel == 0;
        2: return rel == 0 || rel == 1;
        3: return rel >= -1 && rel <= 2;
        default: return rel == 0 && span > 1 && offset >= 1 && offset < 1 + (span - 1) / 2;
      endcase
    endfunction

    // One quadrature step forward or back, then dwell clocks in the new
    // state (in_spec when dwell is at least span + 2).
    function void step(bit forward, int unsigned dwell);
      int signed rel;
      bit in_spec;
      if (dwell == 0) dwell = 1;
      in_spec = dwell >= min_dwell();
      if (forward != last_forward) reversals++;
      last_forward = forward;
      phase = forward ? phase + 2'd1 : phase - 2'd1;
      if (forward) angle = (angle + 1) % steps_per_rev;
      else angle = (angle + steps_per_rev - 1) % steps_per_rev;
      rel = int'(angle) - int'(index_step);
      if (rel > int'(steps_per_rev / 2)) rel -= int'(steps_per_rev);
      if (rel < -int'(steps_per_rev / 2)) rel += int'(steps_per_rev);
      legal_steps++;
      if (in_spec) in_spec_steps++;
      for (int unsigned offset = 0; offset < dwell; offset++) begin
        logic z_next;
        z_next = index_enabled && index_here(offset, dwell, rel);
        if (z_next && !z_level) index_pulses++;
        z_level = z_next;
        push(current_pins(), offset == 0 ? MARK_STEP : MARK_NONE, in_spec, forward);
      end
    endfunction

    // A pulse on one line (0 A, 1 B, 2 Z) of width clocks inside the
    // present state, with pre and post clocks of the state around it.
    function void glitch(int unsigned line, int unsigned width, int unsigned pre,
                         int unsigned post);
      pins_t pins;
      bit is_short;
      is_short = width < span;
      hold(pre);
      for (int unsigned idx = 0; idx < width; idx++) begin
        mark_t mark;
        pins = current_pins();
        case (line)
          0: pins.a = ~pins.a;
          1: pins.b = ~pins.b;
          default: pins.z = ~pins.z;
        endcase
        mark = MARK_NONE;
        if (idx == 0) mark = is_short ? MARK_GLITCH : MARK_LONG_GLITCH;
        // A long pulse is two real transitions: outside the count targets.
        push(pins, mark, is_short);
      end
      if (is_short) short_glitches++;
      else long_glitches++;
      hold(post, is_short);
    endfunction

    // A and B change in the same clock (a jump of two phases), then dwell.
    function void phase_error(int unsigned dwell);
      phase = phase + 2'd2;
      phase_errors++;
      for (int unsigned offset = 0; offset < dwell; offset++) begin
        push(current_pins(), offset == 0 ? MARK_PHASE_ERROR : MARK_NONE, 1'b0);
      end
    endfunction

    // A dwell in [low, high] with a jitter of up to jitter clocks either
    // way, never below floor.
    static function int unsigned jittered(int unsigned nominal, int unsigned jitter,
                                          int unsigned floor);
      int signed value;
      value = int'(nominal);
      if (jitter > 0) value += $urandom_range(0, 2 * jitter) - int'(jitter);
      if (value < int'(floor)) value = int'(floor);
      return int'(value);
    endfunction

    // Speed ramp: count steps in one direction, the dwell moving linearly
    // from dwell_from to dwell_to, each with jitter, never below floor.
    function void ramp(bit forward, int unsigned count, int unsigned dwell_from,
                       int unsigned dwell_to, int unsigned jitter, int unsigned floor);
      for (int unsigned idx = 0; idx < count; idx++) begin
        int signed nominal;
        nominal = int'(dwell_from);
        if (count > 1) begin
          nominal += (int'(dwell_to) - int'(dwell_from)) * int'(idx) / int'(count - 1);
        end
        step(forward, jittered(int'(nominal), jitter, floor));
      end
    endfunction

    // Stop at an edge: the line on the edge chatters back and forth count
    // times (legal steps of dwell at least floor, mixed with short glitches
    // that leave the state unchanged), then holds rest clocks.
    function void chatter(int unsigned count, int unsigned floor, int unsigned rest);
      bit forward;
      forward = last_forward;
      for (int unsigned idx = 0; idx < count; idx++) begin
        if (span > 1 && $urandom_range(0, 2) == 0) begin
          glitch(phase[0] ? 1 : 0, $urandom_range(1, span - 1), 0, floor);
        end else begin
          step(forward, $urandom_range(floor, floor + span));
          forward = ~forward;
        end
      end
      hold(rest);
    endfunction
  endclass

endpackage
