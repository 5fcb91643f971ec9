// echo-check program store: two banks of 64 x 32 flops, combinational read
// ports A (pipeline) and B (checker), one write port loaded through the pins
// and guarded so that a bank either machine runs or a switch will activate
// is never written.
module ec_prog_store #(
    parameter type prog_req_t = ec_pkg::prog_req_t
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  prog_req_t      prog_req_i,
    output logic           prog_err_o,
    input  logic           a_bank_i,
    input  ec_pkg::pc_t    a_addr_i,
    output ec_pkg::instr_t a_data_o,
    input  logic           b_bank_i,
    input  ec_pkg::pc_t    b_addr_i,
    output ec_pkg::instr_t b_data_o,
    input  logic           guard_started_i,
    input  logic           guard_pending_i,
    input  logic           guard_pending_bank_i
);

  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned PORT_A = 0;
  localparam int unsigned PORT_B = 1;

  logic bank_active;
  logic bank_pending;
  logic write_drop;
  logic write_accept;
  logic prog_err_q;
  logic [ec_pkg::NBANKS-1:0] bank_we;
  logic [NUM_PORTS-1:0][ec_pkg::PC_W-1:0] bank_raddr;
  logic [ec_pkg::NBANKS-1:0][NUM_PORTS-1:0][ec_pkg::INSTR_W-1:0] bank_rdata;

  // Write guard: once started, both machines' banks are active (each holds
  // its own select, so both are checked); a pending switch protects the bank
  // it will activate from its capture to its load.
  assign bank_active = guard_started_i && ((prog_req_i.bank == a_bank_i) ||
                                           (prog_req_i.bank == b_bank_i));
  assign bank_pending = guard_pending_i && (prog_req_i.bank == guard_pending_bank_i);
  assign write_drop = prog_req_i.valid && (bank_active || bank_pending);
  assign write_accept = prog_req_i.valid && !(bank_active || bank_pending);

  // Registered error pulse: high in the cycle after each dropped write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_err_q <= 1'b0;
    end else begin
      prog_err_q <= write_drop;
    end
  end

  assign prog_err_o = prog_err_q;

  assign bank_raddr[PORT_A] = a_addr_i;
  assign bank_raddr[PORT_B] = b_addr_i;

  // One-hot bank write enable from the request's bank bit.
  assign bank_we = write_accept ? (ec_pkg::NBANKS'(1) << prog_req_i.bank) : '0;

  for (genvar b = 0; b < ec_pkg::NBANKS; b++) begin : gen_bank
    ec_regarray #(
        .DEPTH    (ec_pkg::PROG_DEPTH),
        .WIDTH    (ec_pkg::INSTR_W),
        .NUM_READ (NUM_PORTS),
        .HAS_RESET(1'b0)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .we_i   (bank_we[b]),
        .waddr_i(prog_req_i.addr),
        .wdata_i(prog_req_i.data),
        .raddr_i(bank_raddr),
        .rdata_o(bank_rdata[b])
    );
  end

  assign a_data_o = bank_rdata[a_bank_i][PORT_A];
  assign b_data_o = bank_rdata[b_bank_i][PORT_B];

`ifndef SYNTHESIS
  // verilog_format: off
  // prog_err_o is high exactly in the cycle after a dropped write, so one
  // dropped write gives one cycle and back-to-back drops give one each.
  a_err_pulse_follows_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_drop |=> prog_err_o)
  else $error("ec_prog_store: dropped write without prog_err_o");

  a_err_only_after_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_drop |=> !prog_err_o)
  else $error("ec_prog_store: prog_err_o without a dropped write");

  // A dropped write touches neither bank.
  a_drop_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_drop |-> bank_we == '0)
  else $error("ec_prog_store: dropped write reached a bank");

  // At most one bank is written per cycle, and only by a valid request.
  a_one_bank_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(bank_we) && (prog_req_i.valid || bank_we == '0))
  else $error("ec_prog_store: bank write enables not one-hot");

  // No bank that either machine runs is ever written once started.
  a_active_bank_protected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    guard_started_i |-> !bank_we[a_bank_i] && !bank_we[b_bank_i])
  else $error("ec_prog_store: write reached an active bank");

  // The bank a pending switch will activate is never written.
  a_pending_bank_protected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    guard_pending_i |-> !bank_we[guard_pending_bank_i])
  else $error("ec_prog_store: write reached the pending bank");

  // An accepted write lands in its bank and no other bank changes.
  for (genvar b = 0; b < ec_pkg::NBANKS; b++) begin : gen_bank_check
    a_write_lands_in_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_we[b]
      |=> gen_bank[b].u_bank.mem_q[$past(prog_req_i.addr)] == $past(prog_req_i.data))
    else $error("ec_prog_store: accepted write not in bank %0d", b);

    a_bank_holds_without_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !bank_we[b]
      |=> $stable(gen_bank[b].u_bank.mem_q))
    else $error("ec_prog_store: bank %0d changed without a write", b);
  end
  // verilog_format: on
`endif

endmodule
