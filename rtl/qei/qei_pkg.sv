// qei shared definitions: widths, register map and fields, decoder and
// reset-mode codes, status bits and the configuration struct.
package qei_pkg;

  // ---------------------------------------------------------------------------
  // Widths and sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned POS_W = 32;
  localparam int unsigned PRESC_W = 8;
  localparam int unsigned DEPTH_W = 4;
  localparam int unsigned FILT_DEPTH_MIN = 2;
  localparam int unsigned FILT_DEPTH_MAX = 16;
  localparam int unsigned IDX_CNT_W = 16;
  localparam int unsigned CMP_PW_W = 16;
  localparam int unsigned CAP_TMR_W = 16;
  localparam int unsigned CAP_CLK_PS_W = 3;
  localparam int unsigned CAP_EDGE_PS_W = 4;
  localparam int unsigned CAP_PRE_W = 7;
  localparam int unsigned CAP_EDGE_W = 15;
  localparam int unsigned NUM_PINS = 3;
  localparam int unsigned STATUS_W = 10;
  localparam int unsigned REG_W = cmn_pkg::BUS_DATA_W;

  // Bit of each encoder line in the 3-bit pin vectors.
  localparam int unsigned PIN_A = 0;
  localparam int unsigned PIN_B = 1;
  localparam int unsigned PIN_Z = 2;

  localparam logic [REG_W-1:0] QEI_ID = 32'h5145_0100;

  // The block's bus structs are the companion blocks' common ones.
  typedef cmn_pkg::reg_req_t reg_req_t;
  typedef cmn_pkg::reg_rsp_t reg_rsp_t;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [PRESC_W-1:0] presc_t;
  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [IDX_CNT_W-1:0] idx_cnt_t;
  typedef logic [CMP_PW_W-1:0] cmp_pw_t;
  typedef logic [CAP_TMR_W-1:0] cap_tmr_t;
  typedef logic [NUM_PINS-1:0] pins_t;
  typedef logic [REG_W-1:0] reg_t;

  // ---------------------------------------------------------------------------
  // Register map: byte offsets (address bits 1:0 are ignored)
  // ---------------------------------------------------------------------------
  typedef logic [cmn_pkg::BUS_ADDR_W-1:0] reg_addr_t;
  localparam reg_addr_t REG_CTRL = 12'h000;
  localparam reg_addr_t REG_FILT = 12'h004;
  localparam reg_addr_t REG_CMD = 12'h008;
  localparam reg_addr_t REG_STATUS = 12'h00C;
  localparam reg_addr_t REG_IRQ_EN = 12'h010;
  localparam reg_addr_t REG_POS = 12'h014;
  localparam reg_addr_t REG_MAX = 12'h018;
  localparam reg_addr_t REG_CMP = 12'h01C;
  localparam reg_addr_t REG_CMP_SHADOW = 12'h020;
  localparam reg_addr_t REG_CMP_PW = 12'h024;
  localparam reg_addr_t REG_IDX_POS = 12'h028;
  localparam reg_addr_t REG_IDX_INFO = 12'h02C;
  localparam reg_addr_t REG_UT_PERIOD = 12'h030;
  localparam reg_addr_t REG_UT_POS = 12'h034;
  localparam reg_addr_t REG_UT_DELTA = 12'h038;
  localparam reg_addr_t REG_CAP_CTRL = 12'h03C;
  localparam reg_addr_t REG_CAP = 12'h040;
  localparam reg_addr_t REG_STATE = 12'h044;
  localparam reg_addr_t REG_ID = 12'h048;

  // ---------------------------------------------------------------------------
  // Decoder and reset-mode codes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MODE_X4     = 3'd0,
    MODE_X2     = 3'd1,
    MODE_X1     = 3'd2,
    MODE_DIRCNT = 3'd3,
    MODE_UP     = 3'd4,
    MODE_DOWN   = 3'd5
  } mode_e;

  typedef enum logic [1:0] {
    RMODE_NEVER       = 2'd0,
    RMODE_INDEX       = 2'd1,
    RMODE_FIRST_INDEX = 2'd2,
    RMODE_MAX_WRAP    = 2'd3
  } rmode_e;

  // Codes 6 and 7 of CTRL.MODE are reserved; a write that sets one is refused.
  function automatic logic mode_valid(logic [2:0] code);
    return code <= MODE_DOWN;
  endfunction

  // ---------------------------------------------------------------------------
  // Register fields, most significant first
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [14:0] reserved;
    logic        cap_en;    // 16
    logic        ut_en;     // 15
    logic        cmp_shd;   // 14
    logic        cmp_en;    // 13
    logic        gate_b;    // 12
    logic        gate_a;    // 11
    logic        gate_en;   // 10
    logic        swap;      // 9
    logic        inv_z;     // 8
    logic        inv_b;     // 7
    logic        inv_a;     // 6
    logic [1:0]  rmode;     // 5:4
    logic [2:0]  mode;      // 3:1
    logic        en;        // 0
  } ctrl_t;

  typedef struct packed {
    logic [19:0] reserved;
    depth_t      depth;     // 11:8, N - 1
    presc_t      presc;     // 7:0, P - 1
  } filt_t;

  typedef struct packed {
    logic [30:0] reserved;
    logic        arm;       // 0
  } cmd_t;

  typedef struct packed {
    logic dir_chg;    // 9
    logic cap_ovf;    // 8
    logic cap;        // 7
    logic uto;        // 6
    logic cmp;        // 5
    logic unf;        // 4
    logic ovf;        // 3
    logic phase_err;  // 2
    logic idx_err;    // 1
    logic idx;        // 0
  } status_t;

  typedef struct packed {
    logic [15:0] reserved;
    cmp_pw_t     width;     // 15:0, pulse of width + 1 cycles
  } cmp_pw_reg_t;

  typedef struct packed {
    logic [13:0] reserved;
    logic        seen;      // 17
    logic        dir;       // 16
    idx_cnt_t    count;     // 15:0
  } idx_info_t;

  typedef struct packed {
    logic [19:0]              reserved_hi;
    logic [CAP_EDGE_PS_W-1:0] edge_ps;      // 11:8
    logic [4:0]               reserved_lo;
    logic [CAP_CLK_PS_W-1:0]  clk_ps;       // 2:0
  } cap_ctrl_t;

  typedef struct packed {
    logic [13:0] reserved;
    logic        dir_chg;   // 17
    logic        ovf;       // 16
    cap_tmr_t    period;    // 15:0
  } cap_t;

  typedef struct packed {
    logic [26:0] reserved;
    logic        cmp_pend;  // 4
    logic        dir;       // 3
    logic        z;         // 2
    logic        b;         // 1
    logic        a;         // 0
  } state_t;

  // ---------------------------------------------------------------------------
  // Configuration struct: reset values and the filter depth floor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pos_t        max_reset;         // MAX after reset
    logic [31:0] ut_period_reset;   // UT_PERIOD after reset
    presc_t      filt_presc_reset;  // FILT.PRESC after reset (P - 1)
    logic [4:0]  filt_depth_reset;  // N after reset, 2 to 16
    logic [4:0]  filt_depth_min;    // lowest N a FILT write can set, 2 to 16
    pins_t       pin_idle;          // reset level of the lines, bit PIN_A/B/Z
  } qei_cfg_t;

  localparam qei_cfg_t QEI_CFG_DEFAULT = '{
      max_reset: 32'hFFFF_FFFF,
      ut_period_reset: 32'd400_000,
      filt_presc_reset: 8'd0,
      filt_depth_reset: 5'd3,
      filt_depth_min: 5'd2,
      pin_idle: 3'b000
  };

endpackage
