// Configurations of the brake proofs: the smallest times the CFG rules
// allow, so that the cover run reaches the hold chop and the test pulses
// within a short depth.
package brake_formal_pkg;

  localparam brake_pkg::brake_cfg_t CFG_SMALL = '{
      cmd_filt: 1,
      fb_filt: 1,
      disc_min: 1,
      disc_max: 8,
      disc_reset: 4,
      settle_min: 3,
      settle_max: 3,
      settle_reset: 3,
      pullin_min: 4,
      pullin_max: 8,
      pullin_reset: 4,
      step_min: 1,
      step_max: 2,
      step_reset: 1,
      duty_min: 4,
      duty_max: 28,
      duty_reset: 4,
      tp_period_min: 24,
      tp_period_max: 64,
      tp_period_reset: 24,
      tp_width_min: 1,
      tp_width_max: 1,
      tp_width_reset: 1,
      hb_min: 16,
      hb_max: 64,
      hb_reset: 64
  };

  // The one-flip proof: one upset enable per register of the block that can
  // reach a switch (the list in its script). The two switch registers come
  // first, as their flips need their own helper terms.
  localparam int unsigned FLIP_N = 71;
  localparam int unsigned FLIP_SW_A = 0;
  localparam int unsigned FLIP_SW_B = 1;

endpackage
