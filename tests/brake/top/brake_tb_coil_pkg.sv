// Coil-and-switch model of the brake benches: two switches in series with
// the coil, each with its own feedback wire (delay, stuck-on, stuck-off,
// open wire, chattering), and the coil current that decides whether the
// brake is mechanically released.
package brake_tb_coil_pkg;

  // What is wrong with one switch or its feedback wire.
  typedef enum int {
    SW_OK,         // conducts as driven, feedback follows after the delay
    SW_STUCK_ON,   // conducts whatever it is driven with
    SW_STUCK_OFF,  // never conducts
    SW_OPEN_FB,    // conducts as driven; the feedback wire is open and reads 0
    SW_FB_HIGH,    // conducts as driven; the feedback is stuck at 1
    SW_CHATTER     // conducts as driven; the feedback bounces after each change
  } sw_fault_e;

  function automatic string fault_name(sw_fault_e fault);
    case (fault)
      SW_OK: return "ok";
      SW_STUCK_ON: return "stuck-on";
      SW_STUCK_OFF: return "stuck-off";
      SW_OPEN_FB: return "open feedback wire";
      SW_FB_HIGH: return "feedback stuck high";
      default: return "chattering feedback";
    endcase
  endfunction

  localparam int unsigned MAX_DELAY = 64;

  // One switch and its feedback wire. The feedback reads on_level while the
  // switch conducts, delayed by delay cycles (the driver stage and the
  // sensing circuit); a chattering feedback reads at random for
  // chatter_len cycles after each change of the switch. A fault can be
  // armed to take effect at the switch's next turn-on (contacts welded by
  // the inrush, for a stuck-on switch).
  class brake_tb_switch;
    sw_fault_e fault;
    sw_fault_e armed;
    bit armed_valid;
    int unsigned delay;
    bit on_level;
    bit open_level;
    int unsigned chatter_len;
    int unsigned since_change;
    bit drive_before;
    // The chatter's noise: a 16-bit LFSR, so that a copy of the model
    // (the upset campaign's replay) chatters exactly like the original.
    bit [15:0] noise;
    // conduct_hist[i]: conduction i cycles ago (bit 0 is this cycle).
    bit [MAX_DELAY:0] conduct_hist;
    bit conduct;
    bit fb;

    function new(int unsigned delay_in = 1, bit on_level_in = 1'b1);
      fault = SW_OK;
      delay = (delay_in > MAX_DELAY) ? MAX_DELAY : delay_in;
      on_level = on_level_in;
      open_level = 1'b0;
      chatter_len = 3;
      armed_valid = 1'b0;
      armed = SW_OK;
      noise = 16'($urandom_range(16'hFFFF, 1));
      reset();
    endfunction

    // Switch off with its feedback settled (power-up, or a reset of the
    // bench's world; the fault stays).
    function void reset();
      conduct_hist = (fault == SW_STUCK_ON) ? '1 : '0;
      conduct = (fault == SW_STUCK_ON);
      fb = reading(conduct);
      since_change = chatter_len;
      drive_before = 1'b0;
    endfunction

    function bit reading(bit conducting);
      case (fault)
        SW_OPEN_FB: return open_level;
        SW_FB_HIGH: return on_level;
        default: return conducting ? on_level : !on_level;
      endcase
    endfunction

    // One cycle with the switch driven by drive; returns the feedback level
    // of this cycle.
    function bit step(bit drive);
      if (armed_valid && drive && !drive_before) begin
        fault = armed;
        armed_valid = 1'b0;
      end
      since_change = (drive != drive_before) ? 0 : since_change + 1;
      drive_before = drive;
      case (fault)
        SW_STUCK_ON: conduct = 1'b1;
        SW_STUCK_OFF: conduct = 1'b0;
        default: conduct = drive;
      endcase
      conduct_hist = {conduct_hist[MAX_DELAY-1:0], conduct};
      fb = reading(conduct_hist[delay]);
      noise = {noise[14:0], noise[15] ^ noise[13] ^ noise[12] ^ noise[10]};
      if (fault == SW_CHATTER && since_change < chatter_len + delay) fb = noise[0];
      return fb;
    endfunction
  endclass

  // The coil: a first-order lag, current += (target - current) >> tau_log2
  // each cycle, target full_scale while both switches conduct and 0
  // otherwise (a time constant of 2^tau_log2 clocks, far longer than the
  // longest test pulse). The brake is released (lifted) once the current
  // has reached pull_in and engages again when it falls below drop_out.
  class brake_tb_coil;
    brake_tb_switch sw_a;
    brake_tb_switch sw_b;
    int unsigned tau_log2;
    int unsigned full_scale;
    int unsigned pull_in;
    int unsigned drop_out;
    int unsigned current;
    bit lifted;
    bit energized;
    // Diagnostics of the run.
    longint unsigned energized_cycles;
    longint unsigned lifted_cycles;

    function new(int unsigned delay_a, int unsigned delay_b, bit on_level,
                 int unsigned full_scale_in = 65536, int unsigned pull_in_in = 13000,
                 int unsigned drop_out_in = 5000);
      sw_a = new(delay_a, on_level);
      sw_b = new(delay_b, on_level);
      tau_log2 = 10;
      full_scale = full_scale_in;
      pull_in = pull_in_in;
      drop_out = drop_out_in;
      energized_cycles = 0;
      lifted_cycles = 0;
      reset();
    endfunction

    function void reset();
      sw_a.reset();
      sw_b.reset();
      current = 0;
      lifted = 1'b0;
      energized = sw_a.conduct && sw_b.conduct;
    endfunction

    function void set_faults(sw_fault_e fault_a, sw_fault_e fault_b);
      sw_a.fault = fault_a;
      sw_b.fault = fault_b;
    endfunction

    // One cycle: the switches driven with drive_a and drive_b; the
    // feedback levels of the cycle come back in fb_a and fb_b.
    function void step(bit drive_a, bit drive_b, output bit fb_a, output bit fb_b);
      fb_a = sw_a.step(drive_a);
      fb_b = sw_b.step(drive_b);
      energized = sw_a.conduct && sw_b.conduct;
      if (energized) begin
        current += (full_scale - current + (1 << tau_log2) - 1) >> tau_log2;
        energized_cycles++;
      end else begin
        current -= (current + (1 << tau_log2) - 1) >> tau_log2;
      end
      if (!lifted && current >= pull_in) lifted = 1'b1;
      else if (lifted && current < drop_out) lifted = 1'b0;
      if (lifted) lifted_cycles++;
    endfunction

    // A copy of the whole state, for the upset campaign's restore.
    function brake_tb_coil clone();
      brake_tb_coil copy;
      copy = new(sw_a.delay, sw_b.delay, sw_a.on_level, full_scale, pull_in, drop_out);
      copy.sw_a.fault = sw_a.fault;
      copy.sw_b.fault = sw_b.fault;
      copy.sw_a.open_level = sw_a.open_level;
      copy.sw_b.open_level = sw_b.open_level;
      copy.sw_a.chatter_len = sw_a.chatter_len;
      copy.sw_b.chatter_len = sw_b.chatter_len;
      copy.sw_a.armed = sw_a.armed;
      copy.sw_b.armed = sw_b.armed;
      copy.sw_a.armed_valid = sw_a.armed_valid;
      copy.sw_b.armed_valid = sw_b.armed_valid;
      copy.sw_a.since_change = sw_a.since_change;
      copy.sw_b.since_change = sw_b.since_change;
      copy.sw_a.drive_before = sw_a.drive_before;
      copy.sw_b.drive_before = sw_b.drive_before;
      copy.sw_a.noise = sw_a.noise;
      copy.sw_b.noise = sw_b.noise;
      copy.sw_a.conduct_hist = sw_a.conduct_hist;
      copy.sw_b.conduct_hist = sw_b.conduct_hist;
      copy.sw_a.conduct = sw_a.conduct;
      copy.sw_b.conduct = sw_b.conduct;
      copy.sw_a.fb = sw_a.fb;
      copy.sw_b.fb = sw_b.fb;
      copy.tau_log2 = tau_log2;
      copy.current = current;
      copy.lifted = lifted;
      copy.energized = energized;
      return copy;
    endfunction
  endclass

endpackage
