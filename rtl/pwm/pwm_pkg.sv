// PWM generator package: widths, codes, the register map and its field
// structs, the event structs and the configuration struct CFG.
package pwm_pkg;

  // -------------------------------------------------------------------------
  // Widths and sizes
  // -------------------------------------------------------------------------
  localparam int unsigned CNT_W = 16;  // counter, period, phase, compares
  localparam int unsigned PRESC_W = 8;  // prescaler: divide by 1 to 256
  localparam int unsigned DEAD_W = 10;  // dead-band delays in clocks
  localparam int unsigned FILT_W = 8;  // trip filter length in clocks
  localparam int unsigned SOC_N_W = 4;  // SOC prescale: every 1st to 16th
  localparam int unsigned NUM_SOC = 2;  // SOCA and SOCB
  localparam int unsigned MAX_CH = 8;  // channel pairs the map has room for
  localparam int unsigned MAX_TRIP = 8;  // trip inputs the map has room for
  localparam int unsigned SYNC_STAGES = 2;  // synchronizer depth of trip_i, sync_i
  localparam int unsigned SOC_A = 0;  // index of SOCA in soc_o
  localparam int unsigned SOC_B = 1;  // index of SOCB in soc_o

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [PRESC_W-1:0] presc_t;
  typedef logic [DEAD_W-1:0] dead_t;
  typedef logic [FILT_W-1:0] filt_t;
  typedef logic [SOC_N_W-1:0] soc_n_t;
  typedef logic [MAX_TRIP-1:0] trip_vec_t;

  // -------------------------------------------------------------------------
  // Codes
  // -------------------------------------------------------------------------
  // Direction of the counter's next step; 0 counts as up, the period as down.
  typedef enum logic {
    DIR_UP   = 1'b0,
    DIR_DOWN = 1'b1
  } dir_e;

  typedef enum logic {
    MODE_UP     = 1'b0,  // edge-aligned: 0 .. prd, then 0
    MODE_UPDOWN = 1'b1   // centre-aligned: 0 .. prd .. 0
  } cnt_mode_e;

  // When a compare shadow moves to its active register.
  typedef enum logic [1:0] {
    LOAD_ZERO   = 2'd0,
    LOAD_PERIOD = 2'd1,
    LOAD_BOTH   = 2'd2,
    LOAD_IMM    = 2'd3
  } load_mode_e;

  // Action qualifier action of one event.
  typedef enum logic [1:0] {
    AQ_NONE   = 2'd0,
    AQ_CLEAR  = 2'd1,
    AQ_SET    = 2'd2,
    AQ_TOGGLE = 2'd3
  } aq_act_e;

  // Trip action of one side; the spare code is off, the safe side.
  typedef enum logic [1:0] {
    TZ_OFF       = 2'd0,
    TZ_ON        = 2'd1,
    TZ_HOLD      = 2'd2,
    TZ_OFF_SPARE = 2'd3
  } trip_act_e;

  typedef enum logic [1:0] {
    SOC_OFF    = 2'd0,
    SOC_UP     = 2'd1,
    SOC_DOWN   = 2'd2,
    SOC_EITHER = 2'd3
  } soc_dir_e;

  typedef enum logic [1:0] {
    SYNCO_NONE = 2'd0,
    SYNCO_PASS = 2'd1,  // the sync event, for a chain of modules
    SYNCO_ZERO = 2'd2,
    SYNCO_CMPB = 2'd3   // compare B of channel 0, either direction
  } synco_sel_e;

  // -------------------------------------------------------------------------
  // Register map: byte offsets
  // -------------------------------------------------------------------------
  typedef logic [cmn_pkg::BUS_ADDR_W-1:0] reg_addr_t;

  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_CTRL = 12'h004;
  localparam reg_addr_t REG_PERIOD = 12'h008;
  localparam reg_addr_t REG_PHASE = 12'h00C;
  localparam reg_addr_t REG_COUNT = 12'h010;
  localparam reg_addr_t REG_PERIOD_ACT = 12'h014;
  localparam reg_addr_t REG_CMD = 12'h018;
  localparam reg_addr_t REG_STATUS = 12'h01C;
  localparam reg_addr_t REG_IRQ_EN = 12'h020;
  localparam reg_addr_t REG_TZ_SEL = 12'h024;
  localparam reg_addr_t REG_TZ_FILT = 12'h028;
  localparam reg_addr_t REG_TZ_STATE = 12'h02C;
  localparam reg_addr_t REG_SOCA = 12'h030;
  localparam reg_addr_t REG_SOCB = 12'h034;

  // Channel ch's registers at CH_BASE + ch * CH_STRIDE + CH_*.
  localparam reg_addr_t CH_BASE = 12'h100;
  localparam reg_addr_t CH_STRIDE = 12'h020;
  localparam reg_addr_t CH_CMPA = 12'h000;
  localparam reg_addr_t CH_CMPB = 12'h004;
  localparam reg_addr_t CH_CTRL = 12'h008;
  localparam reg_addr_t CH_AQ_A = 12'h00C;
  localparam reg_addr_t CH_AQ_B = 12'h010;
  localparam reg_addr_t CH_DB_DELAY = 12'h014;
  localparam reg_addr_t CH_CMP_ACT = 12'h018;
  localparam reg_addr_t CH_OUT_STATE = 12'h01C;

  // ID register: block tag and version.
  localparam logic [15:0] ID_TAG = 16'h5057;
  localparam logic [7:0] ID_VERSION = 8'h01;

  // STATUS and IRQ_EN bit positions.
  localparam int unsigned ST_ZERO = 0;
  localparam int unsigned ST_PERIOD = 1;
  localparam int unsigned ST_OST = 2;
  localparam int unsigned ST_CBC = 3;
  localparam int unsigned ST_SOCA = 4;
  localparam int unsigned ST_SOCB = 5;
  localparam int unsigned ST_ILK_LSB = 8;  // one bit per channel
  localparam int unsigned ST_TRIP_LSB = 16;  // one bit per trip input

  // Bits 5:0 of STATUS: the block-wide events.
  localparam int unsigned ST_EVENT_BITS = 6;

  // TZ_STATE bit positions (read only).
  localparam int unsigned TZS_OST = 0;
  localparam int unsigned TZS_CBC = 1;
  localparam int unsigned TZS_TRIP = 2;
  localparam int unsigned TZS_SYNC_LSB = 8;  // synchronized trip pins
  localparam int unsigned TZS_HIT_LSB = 16;  // filtered hits

  // TZ_SEL field positions.
  localparam int unsigned TZ_OST_LSB = 0;
  localparam int unsigned TZ_CBC_LSB = 8;
  localparam int unsigned TZ_ASYNC_LSB = 16;

  // CMD bit positions (write only).
  localparam int unsigned CMD_SWSYNC = 0;
  localparam int unsigned CMD_FRC_OST = 1;
  localparam int unsigned CMD_FRC_CBC = 2;

  // -------------------------------------------------------------------------
  // Register field structs, most significant field first (32 bits each)
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] rsvd_31_24;
    presc_t     prescale;
    logic [5:0] rsvd_15_10;
    synco_sel_e synco_sel;
    logic       rsvd_7;
    logic       oe;          // outputs enabled; 0 forces every request off
    dir_e       phsdir;      // direction after a phase load (up-down mode)
    logic       phsen;       // sync events load PHASE into the counter
    logic       prd_imm;     // period register without shadow
    logic       lock;        // global update lock: no active register loads
    cnt_mode_e  mode;
    logic       en;          // time base runs
  } ctrl_t;

  typedef struct packed {
    logic [19:0] rsvd_31_12;
    trip_act_e   tz_lo;
    trip_act_e   tz_hi;
    logic        rsvd_7;
    logic        db_src;      // dead-band source: 0 output A, 1 output B
    logic        db_inv;      // complementary with the low side following S
    logic        db_dual;     // independent sides: A to high, B to low
    load_mode_e  loadb;
    load_mode_e  loada;
  } ch_ctrl_t;

  // Bits 11:0 of AQ_A and AQ_B (bits 31:12 are reserved).
  typedef struct packed {
    aq_act_e cbd;
    aq_act_e cbu;
    aq_act_e cad;
    aq_act_e cau;
    aq_act_e prd;
    aq_act_e zro;
  } aq_ctrl_t;

  typedef struct packed {
    logic [5:0] rsvd_31_26;
    dead_t      fed;         // delay after the source falls
    logic [5:0] rsvd_15_10;
    dead_t      red;         // delay after the source rises
  } db_delay_t;

  typedef struct packed {
    logic [7:0] rsvd_31_24;
    trip_vec_t  async_en;
    trip_vec_t  cbc_en;
    trip_vec_t  ost_en;
  } tz_sel_t;

  typedef struct packed {
    logic [7:0] rsvd_31_24;
    soc_n_t     n;           // a pulse every n + 1 matches
    logic [1:0] rsvd_19_18;
    soc_dir_e   dir;
    cnt_t       val;
  } soc_ctrl_t;

  // Writable bits of each register (reserved bits stay 0).
  localparam cmn_pkg::bus_data_t CTRL_WMASK = 32'h00FF_037F;
  localparam cmn_pkg::bus_data_t CNT_WMASK = 32'h0000_FFFF;
  localparam cmn_pkg::bus_data_t CH_CTRL_WMASK = 32'h0000_0F7F;
  localparam cmn_pkg::bus_data_t DB_WMASK = 32'h03FF_03FF;
  localparam cmn_pkg::bus_data_t FILT_WMASK = 32'h0000_00FF;
  localparam cmn_pkg::bus_data_t SOC_WMASK = 32'h00F3_FFFF;

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic entry;   // the counter shows a value it was just given
    logic zero;    // entry of 0
    logic period;  // entry of the active period
  } tb_evt_t;

  typedef struct packed {
    logic cbd;
    logic cbu;
    logic cad;
    logic cau;
  } cmp_evt_t;

  // OUT_STATE register of a channel, bits 5:0.
  typedef struct packed {
    logic lo;     // low-side output register
    logic hi;     // high-side output register
    logic db_lo;  // dead band, low side
    logic db_hi;  // dead band, high side
    logic aq_b;
    logic aq_a;
  } out_state_t;

  // -------------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------------
  typedef struct packed {
    int unsigned num_ch;         // channel pairs, 1 to MAX_CH
    int unsigned num_trip;       // trip inputs, 1 to MAX_TRIP
    int unsigned min_dead;       // minimum dead time in clocks, 1 to 1023
    trip_vec_t   trip_ost_en;    // reset value of TZ_SEL.OST_EN
    trip_vec_t   trip_cbc_en;    // reset value of TZ_SEL.CBC_EN
    trip_vec_t   trip_async_en;  // reset value of TZ_SEL.ASYNC_EN
    trip_vec_t   trip_lock;      // trips whose OST_EN and ASYNC_EN stay set
  } pwm_cfg_t;

  localparam pwm_cfg_t PWM_CFG_DEFAULT = '{
      num_ch: 3,
      num_trip: 2,
      min_dead: 8,
      trip_ost_en: 8'hFF,
      trip_cbc_en: 8'h00,
      trip_async_en: 8'hFF,
      trip_lock: 8'h00
  };

  // Largest value of a DEAD_W-bit field.
  localparam int unsigned DEAD_MAX = (1 << DEAD_W) - 1;

  // A written dead-band delay, clamped to the configured floor.
  function automatic dead_t clamp_dead(dead_t written, dead_t floor_value);
    return (written < floor_value) ? floor_value : written;
  endfunction

endpackage
