// snslink shared definitions: widths, register map and field structs, the
// CRC parameter set, the frame result struct and the configuration struct.
package snslink_pkg;

  // ---------------------------------------------------------------------------
  // Widths and sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned REG_W = cmn_pkg::BUS_DATA_W;
  localparam int unsigned DATA_W = 64;  // widest receive frame
  localparam int unsigned RX_LEN_MIN = 8;  // data bits of a frame, 8 to 64
  localparam int unsigned RX_LEN_MAX = 64;
  localparam int unsigned LEN_W = 7;  // holds 0 to 64
  localparam int unsigned POS_W = 6;  // a bit position in the frame word
  localparam int unsigned TX_LEN_MAX = 32;  // command word bits, 0 to 32
  localparam int unsigned TX_LEN_W = 6;
  localparam int unsigned CRC_MAX_W = 16;  // CRC width 3 to 16
  localparam int unsigned CRC_MIN_W = 3;
  localparam int unsigned CRC_WIDTH_W = 5;
  localparam int unsigned DIV_W = 8;  // SCK half period = SCK_DIV + 2 clocks
  localparam int unsigned HALF_W = 9;  // holds 2 to 257
  localparam int unsigned CS_W = 8;  // setup, hold, gap = field + 1 clocks
  localparam int unsigned TMO_W = 8;  // start-bit window = START_TMO + 1 periods
  localparam int unsigned COMP_W = 5;  // MISO sample delay, 0 to 31 clocks
  localparam int unsigned COMP_MAX = (1 << COMP_W) - 1;
  localparam int unsigned PER_W = 9;  // SCK periods of a frame, up to 256 + 64
  localparam int unsigned TMR_W = 24;  // periodic trigger timer
  localparam int unsigned FCNT_W = 16;  // frame counter
  localparam int unsigned MISS_W = 16;  // missed-trigger counter
  localparam int unsigned ERR_CNT_W = 8;  // consecutive-error counter
  localparam int unsigned SYNC_STAGES = 2;  // synchronizer depth of miso_i, trig_i

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [CRC_MAX_W-1:0] crc_t;
  typedef logic [CRC_WIDTH_W-1:0] crc_width_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [TX_LEN_W-1:0] tx_len_t;
  typedef logic [DIV_W-1:0] div_t;
  typedef logic [CS_W-1:0] cs_time_t;
  typedef logic [TMO_W-1:0] tmo_t;
  typedef logic [COMP_W-1:0] comp_t;
  typedef logic [PER_W-1:0] per_t;
  typedef logic [TMR_W-1:0] tmr_t;
  typedef logic [FCNT_W-1:0] fcnt_t;
  typedef logic [MISS_W-1:0] miss_t;
  typedef logic [ERR_CNT_W-1:0] err_cnt_t;
  typedef logic [REG_W-1:0] reg_t;

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  // Trigger source besides the single shot, which works in every mode; the
  // spare code is software only.
  typedef enum logic [1:0] {
    TRIG_SW       = 2'd0,
    TRIG_PERIODIC = 2'd1,
    TRIG_EXTERNAL = 2'd2,
    TRIG_SW_SPARE = 2'd3
  } trig_src_e;

  // ---------------------------------------------------------------------------
  // Register map: byte offsets (address bits 1:0 are ignored)
  // ---------------------------------------------------------------------------
  typedef logic [cmn_pkg::BUS_ADDR_W-1:0] reg_addr_t;
  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_CTRL = 12'h004;
  localparam reg_addr_t REG_CMD = 12'h008;
  localparam reg_addr_t REG_STATUS = 12'h00C;
  localparam reg_addr_t REG_IRQ_EN = 12'h010;
  localparam reg_addr_t REG_STATE = 12'h014;
  localparam reg_addr_t REG_PERIOD = 12'h018;
  localparam reg_addr_t REG_MISS_CNT = 12'h01C;
  localparam reg_addr_t REG_FORMAT = 12'h020;
  localparam reg_addr_t REG_SCK = 12'h024;
  localparam reg_addr_t REG_CS_TIME = 12'h028;
  localparam reg_addr_t REG_FRAME = 12'h02C;
  localparam reg_addr_t REG_TX_CMD = 12'h030;
  localparam reg_addr_t REG_CRC_CFG = 12'h034;
  localparam reg_addr_t REG_CRC_POLY = 12'h038;
  localparam reg_addr_t REG_CRC_INIT = 12'h03C;
  localparam reg_addr_t REG_CRC_XOROUT = 12'h040;
  localparam reg_addr_t REG_TXCRC_CFG = 12'h044;
  localparam reg_addr_t REG_TXCRC_POLY = 12'h048;
  localparam reg_addr_t REG_TXCRC_INIT = 12'h04C;
  localparam reg_addr_t REG_TXCRC_XOROUT = 12'h050;
  localparam reg_addr_t REG_ERR_MASK_LO = 12'h054;
  localparam reg_addr_t REG_ERR_MASK_HI = 12'h058;
  localparam reg_addr_t REG_WARN_MASK_LO = 12'h05C;
  localparam reg_addr_t REG_WARN_MASK_HI = 12'h060;
  localparam reg_addr_t REG_ERR_THR = 12'h064;
  localparam reg_addr_t REG_RES_STAT = 12'h070;
  localparam reg_addr_t REG_RES_DATA_LO = 12'h074;
  localparam reg_addr_t REG_RES_DATA_HI = 12'h078;
  localparam reg_addr_t REG_RES_CRC = 12'h07C;
  // Every word from REG_ID to this one is mapped except 0x068 and 0x06C.
  localparam reg_addr_t REG_LAST = REG_RES_CRC;

  // ID register: block tag "SL" and version.
  localparam logic [15:0] ID_TAG = 16'h534C;
  localparam logic [7:0] ID_VERSION = 8'h01;

  // STATUS and IRQ_EN bit positions.
  localparam int unsigned ST_DONE = 0;  // a frame ended (any verdict)
  localparam int unsigned ST_OK = 1;  // a frame ended with no error
  localparam int unsigned ST_CRC_ERR = 2;
  localparam int unsigned ST_TIMEOUT = 3;
  localparam int unsigned ST_STUCK = 4;  // all ones or all zeros
  localparam int unsigned ST_SENS_ERR = 5;
  localparam int unsigned ST_SENS_WARN = 6;
  localparam int unsigned ST_LINK_FAULT = 7;  // the sticky link-fault flop itself
  localparam int unsigned ST_TRIG_MISS = 8;
  localparam int unsigned STATUS_W = 9;
  localparam reg_t STATUS_MASK = reg_t'((1 << STATUS_W) - 1);

  // CMD bit positions (write only).
  localparam int unsigned CMD_START = 0;

  // STATE bit positions (read only).
  localparam int unsigned STATE_BUSY = 0;
  localparam int unsigned STATE_LINK_FAULT = 1;
  localparam int unsigned STATE_ERR_CNT_LSB = 8;

  // ---------------------------------------------------------------------------
  // Register field structs, most significant field first (32 bits each)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [28:0] rsvd_31_3;
    trig_src_e   trig_src;
    logic        en;         // triggers start frames
  } ctrl_t;

  typedef struct packed {
    logic [22:0] rsvd_31_9;
    logic        warn_pol;   // level of a sensor warning bit: 1 high, 0 low
    logic        err_pol;    // level of a sensor error bit: 1 high, 0 low
    logic        stuck_en;   // all-ones and all-zeros frames are errors
    logic        txcrc_en;   // the command word is followed by its CRC
    logic        crc_en;     // the received CRC is checked
    logic        start_pol;  // level of the start bit
    logic        start_en;   // wait for acknowledge and start bit
    logic        cpha;
    logic        cpol;
  } format_t;

  typedef struct packed {
    logic [23:0] rsvd_31_8;
    div_t        sck_div;    // half period = SCK_DIV + 2 clocks
  } sck_t;

  typedef struct packed {
    logic [7:0] rsvd_31_24;
    cs_time_t   gap;         // CS high at least GAP + 1 clocks
    cs_time_t   hold;        // last SCK edge to CS high: HOLD + 1 clocks
    cs_time_t   setup;       // CS low to first SCK edge: SETUP + 1 clocks
  } cs_timing_t;

  typedef struct packed {
    logic [2:0] rsvd_31_29;
    comp_t      comp;        // MISO sampled COMP + 1 clocks after the SCK edge
    tmo_t       start_tmo;   // start bit within the first START_TMO + 1 samples
    logic [1:0] rsvd_15_14;
    tx_len_t    tx_len;      // command word bits, 0 to 32
    logic       rsvd_7;
    len_t       rx_len;      // data bits, 8 to 64
  } frame_fmt_t;

  typedef struct packed {
    logic [1:0] rsvd_31_30;
    pos_t       crc_skip;    // first-arriving data bits the CRC does not cover
    logic [1:0] rsvd_23_22;
    pos_t       crc_pos;     // DATA bit of the CRC field's least significant end
    logic [5:0] rsvd_15_10;
    logic       field_lsb;   // the CRC field arrives (or is sent) LSB first
    logic       refout;      // the remainder is reflected before the final XOR
    logic [2:0] rsvd_7_5;
    crc_width_t width;       // 3 to 16
  } crc_cfg_t;

  // Writable bits of each register (reserved bits stay 0).
  localparam reg_t CTRL_WMASK = 32'h0000_0007;
  localparam reg_t FORMAT_WMASK = 32'h0000_01FF;
  localparam reg_t SCK_WMASK = 32'h0000_00FF;
  localparam reg_t CS_TIME_WMASK = 32'h00FF_FFFF;
  localparam reg_t FRAME_WMASK = 32'h1FFF_3F7F;
  localparam reg_t CRC_CFG_WMASK = 32'h3F3F_031F;
  localparam reg_t TXCRC_CFG_WMASK = 32'h0000_031F;
  localparam reg_t CRC_VAL_WMASK = 32'h0000_FFFF;
  localparam reg_t PERIOD_WMASK = 32'h00FF_FFFF;
  localparam reg_t MISS_WMASK = 32'h0000_FFFF;
  localparam reg_t ERR_THR_WMASK = 32'h0000_00FF;

  // ---------------------------------------------------------------------------
  // CRC parameters, frame results
  // ---------------------------------------------------------------------------
  // One CRC definition: the register starts at init and takes the message
  // bits in arrival order, most significant end first; the result is the
  // remainder, reflected if refout, XORed with xorout (width bits each).
  typedef struct packed {
    crc_width_t width;
    crc_t       poly;
    crc_t       init;
    crc_t       xorout;
    logic       refout;
  } crc_par_t;

  typedef struct packed {
    logic sens_warn;
    logic sens_err;
    logic stuck_lo;   // every data bit 0
    logic stuck_hi;   // every data bit 1
    logic timeout;    // no start bit in the window
    logic crc_err;
    logic ok;         // none of crc_err, timeout, stuck_hi, stuck_lo, sens_err
  } res_flags_t;

  // A frame's verdict: the frame word right-aligned (the last bit at bit 0),
  // the computed CRC, the flags.
  typedef struct packed {
    data_t      data;
    crc_t       crc;
    res_flags_t flags;
  } frame_res_t;

  // The result as the block hands it on: the verdict and its frame number.
  typedef struct packed {
    fcnt_t      count;
    data_t      data;
    crc_t       crc;
    res_flags_t flags;
  } result_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int unsigned sck_div_min;    // floor of SCK_DIV (slowest sensor's limit), 0 to 255
    int unsigned sck_div_reset;  // reset value of SCK_DIV, at least sck_div_min
    int unsigned err_thr_max;    // ceiling of ERR_THR, 1 to 255
    int unsigned err_thr_reset;  // reset value of ERR_THR, 1 to err_thr_max
  } snslink_cfg_t;

  localparam snslink_cfg_t SNSLINK_CFG_DEFAULT = '{
      sck_div_min: 0,
      sck_div_reset: 8,
      err_thr_max: 16,
      err_thr_reset: 3
  };

  // Reset values of the frame registers that are not 0.
  localparam len_t RX_LEN_RESET = len_t'(32);
  localparam crc_width_t CRC_WIDTH_RESET = crc_width_t'(6);  // BiSS CRC-6
  localparam crc_t CRC_POLY_RESET = crc_t'(16'h0003);
  localparam crc_t CRC_XOROUT_RESET = crc_t'(16'h003F);
  localparam crc_width_t TXCRC_WIDTH_RESET = crc_width_t'(4);
  localparam crc_t TXCRC_POLY_RESET = crc_t'(16'h0003);

  // ---------------------------------------------------------------------------
  // Register clamps (a written value outside its range is stored clamped)
  // ---------------------------------------------------------------------------
  function automatic len_t clamp_rx_len(len_t written);
    len_t result;
    if (written < len_t'(RX_LEN_MIN)) begin
      result = len_t'(RX_LEN_MIN);
    end else if (written > len_t'(RX_LEN_MAX)) begin
      result = len_t'(RX_LEN_MAX);
    end else begin
      result = written;
    end
    return result;
  endfunction

  function automatic tx_len_t clamp_tx_len(tx_len_t written);
    return (written > tx_len_t'(TX_LEN_MAX)) ? tx_len_t'(TX_LEN_MAX) : written;
  endfunction

  function automatic crc_width_t clamp_crc_width(crc_width_t written);
    crc_width_t result;
    if (written < crc_width_t'(CRC_MIN_W)) begin
      result = crc_width_t'(CRC_MIN_W);
    end else if (written > crc_width_t'(CRC_MAX_W)) begin
      result = crc_width_t'(CRC_MAX_W);
    end else begin
      result = written;
    end
    return result;
  endfunction

  function automatic div_t clamp_div(div_t written, div_t floor_value);
    return (written < floor_value) ? floor_value : written;
  endfunction

  function automatic err_cnt_t clamp_thr(err_cnt_t written, err_cnt_t ceiling);
    err_cnt_t result;
    if (written == '0) begin
      result = err_cnt_t'(1);
    end else if (written > ceiling) begin
      result = ceiling;
    end else begin
      result = written;
    end
    return result;
  endfunction

endpackage
