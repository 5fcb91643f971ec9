// Windowed watchdog with its own clock: bus-domain registers, a command
// channel and a snapshot channel across the two clocks, and the
// watchdog-domain core that judges services and raises the reset request.
module wdog #(
    parameter wdog_pkg::wdog_cfg_t CFG = wdog_pkg::WDOG_CFG_DEFAULT,
    parameter type reg_req_t = cmn_pkg::reg_req_t,
    parameter type reg_rsp_t = cmn_pkg::reg_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     wdg_clk_i,
    input  logic     por_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    output logic     irq_o,
    output logic     rst_req_o
);

  // -------------------------------------------------------------------------
  // Resets: the watchdog domain and both crossings know only the power-on
  // reset; the bus registers also take the system reset.
  // -------------------------------------------------------------------------
  logic sys_rst_raw_n;
  logic bus_por_n;
  logic bus_sys_n;
  logic wdg_rst_n;

  assign sys_rst_raw_n = rst_ni && por_ni;

  cmn_rst_sync #(
      .STAGES(2)
  ) u_bus_por_rst (
      .clk_i (clk_i),
      .rst_ni(por_ni),
      .rst_no(bus_por_n)
  );

  cmn_rst_sync #(
      .STAGES(2)
  ) u_bus_sys_rst (
      .clk_i (clk_i),
      .rst_ni(sys_rst_raw_n),
      .rst_no(bus_sys_n)
  );

  // The system reset as the power-on domain of the bus clock sees it: a
  // synchronized copy, so that gating the command channel with it is not a
  // reset-domain crossing (low two cycles after the system reset asserts,
  // high two cycles after the bus registers leave it).
  logic sys_ok;

  cmn_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sys_sync (
      .clk_i  (clk_i),
      .rst_ni (bus_por_n),
      .async_i(bus_sys_n),
      .sync_o (sys_ok)
  );

  cmn_rst_sync #(
      .STAGES(2)
  ) u_wdg_rst (
      .clk_i (wdg_clk_i),
      .rst_ni(por_ni),
      .rst_no(wdg_rst_n)
  );

  // -------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------
  wdog_pkg::snap_t mirror;
  logic snap_new;
  logic snap_valid;
  logic cmd_busy;
  logic cmd_wr;
  wdog_pkg::cmd_t cmd_bus;
  logic cmd_valid;
  wdog_pkg::cmd_t cmd_wdg;
  logic cmd_done;
  wdog_pkg::snap_t snap_data;
  logic take;

  wdog_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (bus_sys_n),
      .req_i       (reg_req_i),
      .rsp_o       (reg_rsp_o),
      .irq_o       (irq_o),
      .snap_i      (mirror),
      .snap_new_i  (snap_new),
      .snap_valid_i(snap_valid),
      .cmd_busy_i  (cmd_busy),
      .sys_ok_i    (sys_ok),
      .cmd_wr_o    (cmd_wr),
      .cmd_o       (cmd_bus)
  );

  wdog_cmd_cdc u_cmd_cdc (
      .clk_i     (clk_i),
      .rst_ni    (bus_por_n),
      .wr_i      (cmd_wr),
      .cmd_i     (cmd_bus),
      .done_i    (mirror.cmd_done),
      .busy_o    (cmd_busy),
      .wdg_clk_i (wdg_clk_i),
      .wdg_rst_ni(wdg_rst_n),
      .valid_o   (cmd_valid),
      .cmd_o     (cmd_wdg),
      .done_o    (cmd_done)
  );

  wdog_snap_cdc u_snap_cdc (
      .wdg_clk_i (wdg_clk_i),
      .wdg_rst_ni(wdg_rst_n),
      .data_i    (snap_data),
      .take_o    (take),
      .clk_i     (clk_i),
      .rst_ni    (bus_por_n),
      .data_o    (mirror),
      .new_o     (snap_new),
      .valid_o   (snap_valid)
  );

  wdog_core #(
      .CFG(CFG)
  ) u_core (
      .clk_i      (wdg_clk_i),
      .rst_ni     (wdg_rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_i      (cmd_wdg),
      .cmd_done_i (cmd_done),
      .take_i     (take),
      .snap_o     (snap_data),
      .rst_req_o  (rst_req_o)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  // The reset request is off while the watchdog domain is in reset.
  a_no_request_in_reset :
  assert property (@(posedge wdg_clk_i) !wdg_rst_n |-> !rst_req_o)
  else $error("wdog: reset request during the watchdog domain's reset");

  // Once the mirror is valid, a command is refused until its effect is back.
  a_lock_seen_when_idle :
  assert property (@(posedge clk_i) disable iff (!bus_por_n)
    snap_valid && !cmd_busy && mirror.en |-> !cmd_wr ||
      !(cmd_bus.op inside {wdog_pkg::OP_CTRL, wdog_pkg::OP_RELOAD, wdog_pkg::OP_WINDOW,
                           wdog_pkg::OP_WARN, wdog_pkg::OP_RESP}))
  else $error("wdog: a configuration command sent while the mirror shows the lock");
  // verilog_format: on
`endif

endmodule
