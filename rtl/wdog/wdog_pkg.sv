// Windowed watchdog package: widths, keys, the register map and its fields,
// the command and snapshot structs of the two clock-domain crossings, and
// the configuration struct CFG.
package wdog_pkg;

  // -------------------------------------------------------------------------
  // Widths and sizes
  // -------------------------------------------------------------------------
  localparam int unsigned CNT_W = 24;  // counter, reload, window, warning
  localparam int unsigned RESP_W = 16;  // reset-request length in watchdog clocks
  localparam int unsigned CLKMON_W = 16;  // watchdog-clock monitor limit in bus clocks
  localparam int unsigned BCLK_W = 8;  // bus-clock monitor limit in watchdog clocks
  localparam int unsigned KEY_W = 16;  // service and cause-clear keys
  localparam int unsigned SYNC_STAGES = 2;  // flops of every cmn_sync in the block
  localparam int unsigned CAUSE_W = 5;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [RESP_W-1:0] resp_t;
  typedef logic [CLKMON_W-1:0] clkmon_t;
  typedef logic [BCLK_W-1:0] bclk_t;
  typedef logic [KEY_W-1:0] key_t;

  // -------------------------------------------------------------------------
  // Keys (bits 15:0 of the written word)
  // -------------------------------------------------------------------------
  localparam key_t SERVICE_KEY1 = 16'hC35A;  // first key of a service
  localparam key_t SERVICE_KEY2 = 16'h5AC3;  // second key: completes the service
  localparam key_t CAUSE_CLEAR_KEY = 16'hC1EA;  // written to CAUSE, clears it

  // -------------------------------------------------------------------------
  // Register map: byte offsets
  // -------------------------------------------------------------------------
  typedef logic [cmn_pkg::BUS_ADDR_W-1:0] reg_addr_t;

  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_CTRL = 12'h004;
  localparam reg_addr_t REG_RELOAD = 12'h008;
  localparam reg_addr_t REG_WINDOW = 12'h00C;
  localparam reg_addr_t REG_WARN = 12'h010;
  localparam reg_addr_t REG_RESP = 12'h014;
  localparam reg_addr_t REG_CLKMON = 12'h018;
  localparam reg_addr_t REG_KEY = 12'h01C;
  localparam reg_addr_t REG_COUNT = 12'h020;
  localparam reg_addr_t REG_CAUSE = 12'h024;
  localparam reg_addr_t REG_STATE = 12'h028;
  localparam reg_addr_t REG_STATUS = 12'h02C;
  localparam reg_addr_t REG_IRQ_EN = 12'h030;
  // First unmapped word address; everything from here to 0xFFC is unmapped.
  localparam reg_addr_t REG_END = 12'h034;

  // ID register: block tag ("WD") and version.
  localparam logic [15:0] ID_TAG = 16'h5744;
  localparam logic [7:0] ID_VERSION = 8'h01;

  // CTRL bit positions.
  localparam int unsigned CTRL_EN = 0;

  // CAUSE bits (reset-cause register, watchdog domain).
  localparam int unsigned CAUSE_EXPIRE = 0;  // counter reached zero
  localparam int unsigned CAUSE_EARLY = 1;  // service above the window value
  localparam int unsigned CAUSE_BADKEY = 2;  // wrong key value, order or a repeated first key
  localparam int unsigned CAUSE_CMP = 3;  // the two counter copies differ
  localparam int unsigned CAUSE_BCLK = 4;  // bus clock lost

  typedef struct packed {
    logic bclk;
    logic cmp;
    logic badkey;
    logic early;
    logic expire;
  } cause_t;

  // STATUS and IRQ_EN bit positions (bus domain, sticky, write one to clear).
  localparam int unsigned ST_WARN = 0;  // an early warning happened
  localparam int unsigned ST_VIOL = 1;  // a violation happened
  localparam int unsigned ST_WCLK = 2;  // the watchdog clock monitor fired
  localparam int unsigned ST_BITS = 3;

  // STATE bit positions (read only, levels).
  localparam int unsigned STATE_EN = 0;  // enabled, hence locked
  localparam int unsigned STATE_BUSY = 1;  // a command is crossing, or no snapshot yet
  localparam int unsigned STATE_SNAP_VALID = 2;  // a snapshot arrived since power-on
  localparam int unsigned STATE_WCLK_STOP = 3;  // no snapshot within CLKMON bus clocks
  localparam int unsigned STATE_RST_REQ = 4;  // reset request high (snapshot)
  localparam int unsigned STATE_KEY_FIRST = 5;  // first key accepted (snapshot)
  localparam int unsigned STATE_BCLK_LOST = 6;  // watchdog side saw no bus ack (snapshot)
  localparam int unsigned STATE_BITS = 7;

  // Writable bits of each register (reserved bits read 0, writes ignored).
  localparam cmn_pkg::bus_data_t CTRL_WMASK = 32'h0000_0001;
  localparam cmn_pkg::bus_data_t CNT_WMASK = 32'h00FF_FFFF;
  localparam cmn_pkg::bus_data_t RESP_WMASK = 32'h0000_FFFF;
  localparam cmn_pkg::bus_data_t CLKMON_WMASK = 32'h0000_FFFF;
  localparam cmn_pkg::bus_data_t KEY_WMASK = 32'h0000_FFFF;
  localparam cmn_pkg::bus_data_t STATUS_MASK = 32'h0000_0007;

  // -------------------------------------------------------------------------
  // Bus to watchdog domain: commands (toggle handshake)
  // -------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OP_CTRL      = 3'd0,  // data[0]: EN
    OP_RELOAD    = 3'd1,
    OP_WINDOW    = 3'd2,
    OP_WARN      = 3'd3,
    OP_RESP      = 3'd4,  // data[15:0], clamped to CFG.resp_len_min
    OP_KEY       = 3'd5,  // data[15:0]: the written key
    OP_CAUSE_CLR = 3'd6,  // data[15:0]: CAUSE_CLEAR_KEY
    OP_NONE      = 3'd7   // never sent; the core ignores it
  } cmd_op_e;

  typedef struct packed {
    cmd_op_e op;
    cnt_t    data;
  } cmd_t;

  // -------------------------------------------------------------------------
  // Watchdog to bus domain: snapshot of the watchdog state (toggle handshake)
  // -------------------------------------------------------------------------
  typedef struct packed {
    logic   cmd_done;   // toggles when the core has applied a command
    logic   viol_evt;   // a violation since the previous snapshot
    logic   warn_evt;   // an early warning since the previous snapshot
    logic   bclk_lost;  // no bus ack for CFG.bclk_timeout watchdog clocks
    logic   rst_req;    // reset request output
    logic   key_first;  // first key accepted, second key awaited
    cause_t cause;
    logic   en;         // enabled (and locked)
    resp_t  resp_len;
    cnt_t   warn;
    cnt_t   window;
    cnt_t   reload;
    cnt_t   cnt;        // counter, first copy
  } snap_t;

  // -------------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------------
  typedef struct packed {
    cnt_t    reload_reset;    // RELOAD after power-on reset
    cnt_t    window_reset;    // WINDOW after power-on reset (at or above reload: open)
    cnt_t    warn_reset;      // WARN after power-on reset (0: no warning)
    resp_t   resp_len_reset;  // RESP after power-on reset, at least resp_len_min
    resp_t   resp_len_min;    // floor of RESP (1 or more): a shorter write is clamped
    clkmon_t clkmon_reset;    // CLKMON after system reset, in bus clocks
    bclk_t   bclk_timeout;    // watchdog clocks without a bus ack: bus clock lost (0: off)
  } wdog_cfg_t;

  localparam wdog_cfg_t WDOG_CFG_DEFAULT = '{
      reload_reset: 24'hFF_FFFF,
      window_reset: 24'hFF_FFFF,
      warn_reset: 24'h00_0000,
      resp_len_reset: 16'd64,
      resp_len_min: 16'd16,
      clkmon_reset: 16'd256,
      bclk_timeout: 8'd32
  };

  // A written reset-request length, clamped to the configured floor.
  function automatic resp_t clamp_resp(resp_t written, resp_t floor_value);
    return (written < floor_value) ? floor_value : written;
  endfunction

endpackage
