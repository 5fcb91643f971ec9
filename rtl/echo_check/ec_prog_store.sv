// echo-check program store: two banks of 64 x 32 flops, combinational read
// ports A (pipeline) and B (checker), one write port loaded through the pins,
// guarded so that a bank either machine runs or a switch will activate is
// never written, and registered so that no pin reaches a bank flop.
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
  prog_req_t write_q;
  logic write_pending_q;
  logic late_active;
  logic late_pending;
  logic late_drop;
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

  // Write register: an accepted write lands at the next edge, so the pins
  // end at these flops and the bank flops are fed from inside the block
  // (the pins' hold checks then stop here, not at 4,096 bank flops). The
  // fields load only with an accepted write, so a spurious valid rewrites
  // the last word where it already is.
  // Like the arrays it feeds, the register has no reset: a write accepted
  // in the cycle before a reset asserts still lands, at the first edge in
  // reset, as it landed one edge earlier without the register. In reset the
  // guard accepts nothing (the top level masks valid), so from that edge on
  // the register is empty and the block leaves every reset with it empty,
  // whatever its initial value.
  always_ff @(posedge clk_i) begin
    write_q.valid <= write_accept;
    if (write_accept) begin
      write_q.bank    <= prog_req_i.bank;
      write_q.addr    <= prog_req_i.addr;
      write_q.data    <= prog_req_i.data;
      write_pending_q <= guard_pending_i;
    end
  end

  // Second check at the write edge: the banks the machines run now, and the
  // bank of a switch that was already pending at judgement. Neither moves
  // between judgement and write without an upset, so this drops nothing in
  // operation; it keeps an upset in the registered bank bit from steering
  // the word into a protected bank.
  assign late_active = guard_started_i && ((write_q.bank == a_bank_i) ||
                                           (write_q.bank == b_bank_i));
  assign late_pending = write_pending_q && guard_pending_i &&
      (write_q.bank == guard_pending_bank_i);
  assign late_drop = write_q.valid && (late_active || late_pending);

  // Registered error pulse: high in the cycle after each dropped write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_err_q <= 1'b0;
    end else begin
      prog_err_q <= write_drop || late_drop;
    end
  end

  assign prog_err_o = prog_err_q;

  assign bank_raddr[PORT_A] = a_addr_i;
  assign bank_raddr[PORT_B] = b_addr_i;

  // One-hot bank write enable from the registered bank bit.
  assign bank_we = (write_q.valid && !late_drop) ? (ec_pkg::NBANKS'(1) << write_q.bank) : '0;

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
        .waddr_i(write_q.addr),
        .wdata_i(write_q.data),
        .raddr_i(bank_raddr),
        .rdata_o(bank_rdata[b])
    );
  end

  assign a_data_o = bank_rdata[a_bank_i][PORT_A];
  assign b_data_o = bank_rdata[b_bank_i][PORT_B];

`ifndef SYNTHESIS
  // verilog_format: off
  // prog_err_o is high exactly in the cycle after a dropped write (at
  // judgement or, after an upset, at the second check).
  a_err_pulse_follows_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_drop || late_drop |=> prog_err_o)
  else $error("ec_prog_store: dropped write without prog_err_o");

  a_err_only_after_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_drop && !late_drop |=> !prog_err_o)
  else $error("ec_prog_store: prog_err_o without a dropped write");

  // An accepted write is registered with its fields and lands at the next
  // edge; a dropped one leaves the register empty.
  a_accept_registers_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_accept
    |=> write_q.valid && (write_q.bank == $past(prog_req_i.bank))
        && (write_q.addr == $past(prog_req_i.addr))
        && (write_q.data == $past(prog_req_i.data)))
  else $error("ec_prog_store: accepted write not in the write register");

  a_drop_registers_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_accept |=> !write_q.valid)
  else $error("ec_prog_store: write register filled without an accepted write");

  // The top level masks the request's valid while the block is in reset,
  // so the register is empty from the first edge in reset on, and so at
  // the release of every reset.
  a_no_request_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !prog_req_i.valid)
  else $error("ec_prog_store: write request while in reset");

  a_register_empty_in_reset :
  assert property (@(posedge clk_i) !rst_ni && $past(!rst_ni) |-> !write_q.valid)
  else $error("ec_prog_store: write register not empty in reset");

  // At most one bank is written per cycle, and only from the register.
  a_one_bank_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(bank_we) && (write_q.valid || bank_we == '0))
  else $error("ec_prog_store: bank write enables not one-hot");

  // No bank that either machine runs is ever written once started.
  a_active_bank_protected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    guard_started_i |-> !bank_we[a_bank_i] && !bank_we[b_bank_i])
  else $error("ec_prog_store: write reached an active bank");

  // The bank a pending switch will activate is never judged writable; a
  // write it accepted before the capture may still land (cycle 0).
  a_pending_bank_protected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    guard_pending_i && write_accept |-> prog_req_i.bank != guard_pending_bank_i)
  else $error("ec_prog_store: write to the pending bank accepted");

  // An accepted write lands in its bank and no other bank changes.
  for (genvar b = 0; b < ec_pkg::NBANKS; b++) begin : gen_bank_check
    a_write_lands_in_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_we[b]
      |=> gen_bank[b].u_bank.mem_q[$past(write_q.addr)] == $past(write_q.data))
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
