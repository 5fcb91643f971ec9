// Constrained-random register programs for the pwm top-level bench: one
// object is a whole configuration of the block (time base, every channel,
// trip zones, events); scalars are randomized, the per-channel fields are
// filled in post_randomize.
package pwm_tb_program_pkg;

  localparam int unsigned MAX_CH = 8;

  // Action-qualifier templates: the usual waveforms, then random actions.
  typedef enum int unsigned {
    AQ_EDGE_ALIGNED,  // up: zero set, CAU clear
    AQ_CENTRE,        // up-down: CAU set, CAD clear
    AQ_ASYMMETRIC,    // A: CAU set, CBD clear; B: zero set, CAD clear
    AQ_TOGGLE,        // toggle at zero or period
    AQ_RANDOM
  } aq_style_e;

  class pwm_program;
    int unsigned num_ch;
    int unsigned min_dead;

    rand bit updown;
    rand bit [7:0] prescale;
    rand bit [15:0] period;
    rand bit prd_imm;
    rand bit phsen;
    rand bit phsdir;
    rand bit [1:0] synco_sel;
    rand bit [15:0] phase;
    rand bit [7:0] ost_en;
    rand bit [7:0] cbc_en;
    rand bit [7:0] async_en;
    rand bit [7:0] filter;
    rand bit [31:0] irq_en;
    rand bit [31:0] soca;
    rand bit [31:0] socb;
    rand int unsigned aq_style;
    rand int unsigned dead_style;

    constraint c_period {
      period dist {
        16'd0 := 1,
        16'd1 := 1,
        [16'd2 : 16'd12] :/ 6,
        [16'd13 : 16'd60] :/ 6,
        [16'd61 : 16'd400] :/ 1
      };
    }
    constraint c_prescale {
      prescale dist {
        8'd0 := 12,
        [8'd1 : 8'd3] :/ 4,
        [8'd4 : 8'd255] :/ 1
      };
    }
    constraint c_phase {phase <= period + 16'd4;}
    constraint c_filter {
      filter dist {
        8'd0 := 6,
        [8'd1 : 8'd4] :/ 3,
        [8'd5 : 8'd30] :/ 1
      };
    }
    // Half the programs without one-shot trips: a latched trip would hold
    // the outputs off for the rest of the program.
    constraint c_trip_enables {
      ost_en dist {
        8'd0 := 1,
        [8'd1 : 8'd255] :/ 1
      };
    }
    constraint c_styles {
      aq_style < 5;
      dead_style < 4;
    }

    // Per-channel fields.
    bit [15:0] cmpa[MAX_CH];
    bit [15:0] cmpb[MAX_CH];
    bit [31:0] ch_ctrl[MAX_CH];
    bit [31:0] aq_a[MAX_CH];
    bit [31:0] aq_b[MAX_CH];
    bit [31:0] db_delay[MAX_CH];

    function new(int unsigned num_ch_in, int unsigned min_dead_in);
      num_ch   = num_ch_in;
      min_dead = min_dead_in;
    endfunction

    // A compare value near the period or zero, where the corners are.
    function bit [15:0] pick_compare();
      case ($urandom_range(
          7, 0
      ))
        0: return 16'd0;
        1: return period;
        2: return period + 16'd1;
        3: return (period > 0) ? period - 16'd1 : 16'd0;
        default: return 16'($urandom_range(int'(period) + 1, 0));
      endcase
    endfunction

    function bit [9:0] pick_delay();
      case (dead_style)
        0: return 10'($urandom_range(int'(min_dead) - 1, 0));  // below the floor: clamped
        1: return 10'(min_dead);
        2: return 10'($urandom_range(int'(min_dead) + 6, int'(min_dead)));
        default:
        return 10'($urandom_range(3 * int'(period) + 20, 0));  // maybe longer than the pulse
      endcase
    endfunction

    function bit [31:0] pick_actions(bit is_b);
      case (aq_style)
        AQ_EDGE_ALIGNED: return is_b ? 32'h0000_0102 : 32'h0000_0012;
        AQ_CENTRE: return is_b ? 32'h0000_0600 : 32'h0000_0060;
        AQ_ASYMMETRIC: return is_b ? 32'h0000_0042 : 32'h0000_0420;
        AQ_TOGGLE: return is_b ? 32'h0000_000C : 32'h0000_0003;
        default: return 32'($urandom) & 32'h0000_0FFF;
      endcase
    endfunction

    function void post_randomize();
      // SOC values within the count range, a direction, a small prescale.
      soca = {8'd0, 4'($urandom_range(3, 0)), 2'd0, 2'($urandom_range(3, 1)), pick_compare()};
      socb = {8'd0, 4'($urandom), 2'd0, 2'($urandom), pick_compare()};
      for (int ch = 0; ch < MAX_CH; ch++) begin
        cmpa[ch] = pick_compare();
        cmpb[ch] = pick_compare();
        // Load modes, dead-band mode and source, trip actions.
        ch_ctrl[ch] = 32'($urandom) & 32'h0000_0F7F;
        // Complementary modes are the usual ones; independent sides sometimes.
        if ($urandom_range(3, 0) != 0) ch_ctrl[ch][4] = 1'b0;
        // Trip actions mostly both off, the default.
        if ($urandom_range(2, 0) != 0) ch_ctrl[ch][11:8] = 4'b0000;
        aq_a[ch] = pick_actions(1'b0);
        aq_b[ch] = pick_actions(1'b1);
        db_delay[ch] = {6'd0, pick_delay(), 6'd0, pick_delay()};
      end
    endfunction
  endclass

endpackage
