// Holding-brake driver package: widths, sequencer states, the fault cause
// record, the register map and key, the per-channel timing set and the
// configuration struct CFG with its safety floors and ceilings.
package brake_pkg;

  // -------------------------------------------------------------------------
  // Widths and sizes
  // -------------------------------------------------------------------------
  localparam int unsigned TIME_W = 28;  // every time in clocks (0.67 s at 400 MHz)
  localparam int unsigned STEP_W = 16;  // clocks per hold-chop step
  localparam int unsigned DUTY_W = 6;  // hold duty in steps (written 0..63, clamped)
  localparam int unsigned CHOP_STEPS = 32;  // steps per hold-chop period
  localparam int unsigned PHASE_W = 5;  // step index 0..CHOP_STEPS-1
  localparam int unsigned FILT_W = 4;  // filter run counter: lengths 1..15
  localparam int unsigned SYNC_STAGES = 2;  // synchronizer depth of every pin
  localparam int unsigned NUM_CH = 2;  // channel A (high side), B (low side)
  localparam int unsigned CH_A = 0;
  localparam int unsigned CH_B = 1;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [DUTY_W-1:0] duty_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [FILT_W-1:0] filt_t;

  localparam time_t TIME_MAX = '1;
  localparam step_t STEP_MAX = '1;

  // -------------------------------------------------------------------------
  // Sequencer state of one channel
  // -------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SEQ_OFF    = 2'd0,  // switch off (engaged, or stopped by a fault)
    SEQ_PULLIN = 2'd1,  // released, full on for the pull-in time
    SEQ_HOLD   = 2'd2   // released, full on (A) or chopping (B)
  } seq_state_e;

  // -------------------------------------------------------------------------
  // Fault cause record: one bit per detector, itemized per channel. The
  // same layout is used by CAUSE, STATUS and IRQ_EN (bits 9:0).
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic latch;   // 9: the two fault latches differ
    logic cfg;     // 8: the two copies of the timing registers differ
    logic hb;      // 7: heartbeat: no toggle for longer than HB_TIMEOUT
    logic tp_b;    // 6: channel B test pulse: feedback did not fall
    logic tp_a;    // 5: channel A test pulse: feedback did not fall
    logic rb_b;    // 4: channel B readback mismatch
    logic rb_a;    // 3: channel A readback mismatch
    logic disc_b;  // 2: discrepancy longer than DISC_TIME, channel B's view
    logic disc_a;  // 1: discrepancy longer than DISC_TIME, channel A's view
    logic por;     // 0: reset (every reset latches the fault)
  } cause_t;

  localparam int unsigned CAUSE_W = $bits(cause_t);
  localparam cause_t CAUSE_RESET = '{por: 1'b1, default: 1'b0};

  // -------------------------------------------------------------------------
  // Timing set: the register values one channel uses, held once per channel
  // -------------------------------------------------------------------------
  typedef struct packed {
    time_t disc;       // discrepancy time tolerated
    time_t settle;     // feedback settle time after a switch change
    time_t pullin;     // pull-in time, full on
    step_t hold_step;  // clocks per chop step
    duty_t hold_duty;  // on-steps per chop period
    time_t tp_period;  // test-pulse period
    time_t tp_width;   // test-pulse width
  } timing_t;

  // -------------------------------------------------------------------------
  // Register map: byte offsets
  // -------------------------------------------------------------------------
  typedef logic [cmn_pkg::BUS_ADDR_W-1:0] reg_addr_t;

  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_CTRL = 12'h004;
  localparam reg_addr_t REG_STATUS = 12'h008;
  localparam reg_addr_t REG_IRQ_EN = 12'h00C;
  localparam reg_addr_t REG_CAUSE = 12'h010;
  localparam reg_addr_t REG_STATE = 12'h014;
  localparam reg_addr_t REG_CLEAR = 12'h018;
  localparam reg_addr_t REG_DISC_TIME = 12'h020;
  localparam reg_addr_t REG_SETTLE_TIME = 12'h024;
  localparam reg_addr_t REG_PULLIN_TIME = 12'h028;
  localparam reg_addr_t REG_HOLD_STEP = 12'h02C;
  localparam reg_addr_t REG_HOLD_DUTY = 12'h030;
  localparam reg_addr_t REG_TP_PERIOD = 12'h034;
  localparam reg_addr_t REG_TP_WIDTH = 12'h038;
  localparam reg_addr_t REG_HB_TIMEOUT = 12'h03C;

  // ID register: block tag and version.
  localparam logic [15:0] ID_TAG = 16'h4252;
  localparam logic [7:0] ID_VERSION = 8'h01;
  localparam cmn_pkg::bus_data_t ID_VALUE = {ID_TAG, 8'h00, ID_VERSION};

  // The one value of CLEAR that clears the fault latches (all four strobes).
  localparam cmn_pkg::bus_data_t CLEAR_KEY = 32'h5AFE_B4A7;

  // CTRL bit positions.
  localparam int unsigned CTRL_LOCK = 0;

  // STATE register bit positions (read only).
  localparam int unsigned STATE_SEQ_A_LSB = 0;  // 1:0 sequencer state of A
  localparam int unsigned STATE_SEQ_B_LSB = 2;  // 3:2 sequencer state of B
  localparam int unsigned STATE_SW_A = 4;
  localparam int unsigned STATE_SW_B = 5;
  localparam int unsigned STATE_FLT_A = 6;
  localparam int unsigned STATE_FLT_B = 7;
  localparam int unsigned STATE_VIEW_A_LSB = 8;  // 9:8 A's view: {cmd B, cmd A}
  localparam int unsigned STATE_VIEW_B_LSB = 10;  // 11:10 B's view: {cmd B, cmd A}
  localparam int unsigned STATE_FB_A = 12;  // filtered feedback of A
  localparam int unsigned STATE_FB_B = 13;
  localparam int unsigned STATE_HB = 14;  // synchronized heartbeat
  localparam int unsigned STATE_LOCK = 15;
  localparam int unsigned STATE_W = 16;  // width of the STATE word

  // Writable bits of the registers (reserved bits read 0).
  localparam cmn_pkg::bus_data_t TIME_WMASK = cmn_pkg::bus_data_t'(TIME_MAX);
  localparam cmn_pkg::bus_data_t STEP_WMASK = cmn_pkg::bus_data_t'(STEP_MAX);
  localparam cmn_pkg::bus_data_t DUTY_WMASK = cmn_pkg::bus_data_t'({DUTY_W{1'b1}});
  localparam cmn_pkg::bus_data_t CAUSE_MASK = cmn_pkg::bus_data_t'({CAUSE_W{1'b1}});

  // -------------------------------------------------------------------------
  // Configuration: filter lengths, and for every timing register its reset
  // value, floor and ceiling (the register clamps a write into them)
  // -------------------------------------------------------------------------
  typedef struct packed {
    int unsigned cmd_filt;         // command filter length, 1..15
    int unsigned fb_filt;          // feedback filter length, 1..15
    int unsigned disc_min;
    int unsigned disc_max;
    int unsigned disc_reset;
    int unsigned settle_min;
    int unsigned settle_max;
    int unsigned settle_reset;
    int unsigned pullin_min;
    int unsigned pullin_max;
    int unsigned pullin_reset;
    int unsigned step_min;
    int unsigned step_max;
    int unsigned step_reset;
    int unsigned duty_min;
    int unsigned duty_max;
    int unsigned duty_reset;
    int unsigned tp_period_min;
    int unsigned tp_period_max;
    int unsigned tp_period_reset;
    int unsigned tp_width_min;
    int unsigned tp_width_max;
    int unsigned tp_width_reset;
    int unsigned hb_min;
    int unsigned hb_max;
    int unsigned hb_reset;
  } brake_cfg_t;

  // Small times so that simulation reaches every phase quickly; a product
  // sets CFG for its coil and switches (the rules of brake_cfg_ok hold).
  localparam brake_cfg_t BRAKE_CFG_DEFAULT = '{
      cmd_filt: 4,
      fb_filt: 2,
      disc_min: 1,
      disc_max: 4096,
      disc_reset: 64,
      settle_min: 4,
      settle_max: 100,
      settle_reset: 32,
      pullin_min: 128,
      pullin_max: 1 << 24,
      pullin_reset: 256,
      step_min: 16,
      step_max: 65535,
      step_reset: 16,
      duty_min: 8,
      duty_max: 24,
      duty_reset: 16,
      tp_period_min: 1024,
      tp_period_max: 1 << 24,
      tp_period_reset: 2048,
      tp_width_min: 2,
      tp_width_max: 64,
      tp_width_reset: 8,
      hb_min: 16,
      hb_max: 1 << 24,
      hb_reset: 4096
  };

  // The consistency rules of a CFG (the specification's Interfaces page).
  function automatic bit brake_cfg_ok(brake_cfg_t cfg);
    int unsigned short_interval;
    bit ok;
    ok = 1'b1;
    ok &= (cfg.cmd_filt >= 1) && (cfg.cmd_filt <= 15);
    ok &= (cfg.fb_filt >= 1) && (cfg.fb_filt <= 15);
    ok &= (cfg.disc_min >= 1) && (cfg.disc_min <= cfg.disc_reset) &&
        (cfg.disc_reset <= cfg.disc_max) && (cfg.disc_max <= TIME_MAX);
    ok &= (cfg.settle_min >= cfg.fb_filt + 2) && (cfg.settle_min <= cfg.settle_reset) &&
        (cfg.settle_reset <= cfg.settle_max) && (cfg.settle_max <= TIME_MAX);
    // A turn-on is compared from the settle time on, before the chop starts.
    ok &= (cfg.pullin_min > cfg.settle_max) && (cfg.pullin_min <= cfg.pullin_reset) &&
        (cfg.pullin_reset <= cfg.pullin_max) && (cfg.pullin_max <= TIME_MAX);
    ok &= (cfg.step_min >= 1) && (cfg.step_min <= cfg.step_reset) &&
        (cfg.step_reset <= cfg.step_max) && (cfg.step_max <= STEP_MAX);
    ok &= (cfg.duty_min >= 1) && (cfg.duty_min <= cfg.duty_reset) &&
        (cfg.duty_reset <= cfg.duty_max) && (cfg.duty_max <= CHOP_STEPS - 1);
    ok &= (cfg.tp_period_min >= 4) && (cfg.tp_period_min <= cfg.tp_period_reset) &&
        (cfg.tp_period_reset <= cfg.tp_period_max) && (cfg.tp_period_max <= TIME_MAX);
    ok &= (cfg.tp_width_min >= cfg.fb_filt) && (cfg.tp_width_min <= cfg.tp_width_reset) &&
        (cfg.tp_width_reset <= cfg.tp_width_max) && (cfg.tp_width_max <= TIME_MAX);
    ok &= (cfg.hb_min >= 1) && (cfg.hb_min <= cfg.hb_reset) && (cfg.hb_reset <= cfg.hb_max) &&
        (cfg.hb_max <= TIME_MAX);
    // Every chop interval outlasts the longest settle time, so each one
    // ends in a compared stable point.
    short_interval = (cfg.duty_min < CHOP_STEPS - cfg.duty_max) ? cfg.duty_min :
        CHOP_STEPS - cfg.duty_max;
    ok &= (short_interval * cfg.step_min > cfg.settle_max);
    // A pulse and its check window fit in a quarter of the shortest period.
    ok &= ((cfg.tp_period_min >> 2) >= cfg.tp_width_max + cfg.settle_max + 2);
    return ok;
  endfunction

  // A written value clamped into [floor, ceiling].
  function automatic time_t clamp_time(time_t written, time_t floor_value, time_t ceiling_value);
    if (written < floor_value) begin
      return floor_value;
    end
    if (written > ceiling_value) begin
      return ceiling_value;
    end
    return written;
  endfunction

  // Reset value of one channel's timing set.
  function automatic timing_t timing_reset(brake_cfg_t cfg);
    timing_t timing;
    timing.disc = time_t'(cfg.disc_reset);
    timing.settle = time_t'(cfg.settle_reset);
    timing.pullin = time_t'(cfg.pullin_reset);
    timing.hold_step = step_t'(cfg.step_reset);
    timing.hold_duty = duty_t'(cfg.duty_reset);
    timing.tp_period = time_t'(cfg.tp_period_reset);
    timing.tp_width = time_t'(cfg.tp_width_reset);
    return timing;
  endfunction

endpackage
