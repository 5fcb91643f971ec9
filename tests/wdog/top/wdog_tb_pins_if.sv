// The wdog pins that are not the register bus, as the top bench samples
// them, and the handshake outputs it watches for the crossing figures
// (the instances and ports the specification names).
interface wdog_tb_pins_if;
  logic rst_req;
  logic irq;
  // u_cmd_cdc.valid_o, u_snap_cdc.take_o, u_snap_cdc.new_o
  logic cmd_valid;
  logic snap_take;
  logic snap_new;
  // The reset controller's output (rst_req_o back to the system reset),
  // ANDed with the bench's own system reset.
  logic ctrl_rst_n;
  // Upset requests from the bench (served by the bench module).
  bit upset_req;
  int unsigned upset_bit;
endinterface
