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
  logic write_valid_q;
  logic write_bank_q;
  logic write_bank_copy_q;
  ec_pkg::pc_t write_addr_q;
  ec_pkg::instr_t write_data_q;
  logic late_active;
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
  // fields load only with an accepted write, so once a write has been
  // accepted a spurious valid rewrites the last word where it already is.
  // Like the arrays it feeds, the register has no reset: a write accepted
  // in the cycle before a reset asserts still lands, at the first edge in
  // reset; a reset here would lose it without prog_err_o. In reset the
  // guard accepts nothing (the top level masks valid), so from the first
  // edge in reset on the register is empty, and every release finds it
  // empty whatever its value at power-up.
  // The bank bit is held twice and the copies compared at the write edge:
  // it alone decides which bank the word enters, and one upset in it could
  // otherwise steer an accepted word into the bank a switch is about to
  // activate. The copies share their input, so keep preserves both.
  (* keep *)
  always_ff @(posedge clk_i) begin
    write_valid_q <= write_accept;
    if (write_accept) begin
      write_bank_q      <= prog_req_i.bank;
      write_bank_copy_q <= prog_req_i.bank;
      write_addr_q      <= prog_req_i.addr;
      write_data_q      <= prog_req_i.data;
    end
  end

  // Second check at the write edge: the bank copies agree and the bank is
  // run by neither machine. Without an upset neither ever drops a write:
  // the machines' banks change only at a load, and a write judged in the
  // load cycle was accepted only for the bank not being loaded. The active
  // check keeps a spurious valid (before any write since power-up, when
  // the fields are undefined) out of a bank the machines run.
  assign late_active = guard_started_i && ((write_bank_q == a_bank_i) ||
                                           (write_bank_q == b_bank_i));
  assign late_drop = write_valid_q && (late_active || (write_bank_q != write_bank_copy_q));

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
  assign bank_we = (write_valid_q && !late_drop) ? (ec_pkg::NBANKS'(1) << write_bank_q) : '0;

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
        .waddr_i(write_addr_q),
        .wdata_i(write_data_q),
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
    |=> write_valid_q && (write_bank_q == $past(prog_req_i.bank))
        && (write_bank_copy_q == $past(prog_req_i.bank))
        && (write_addr_q == $past(prog_req_i.addr))
        && (write_data_q == $past(prog_req_i.data)))
  else $error("ec_prog_store: accepted write not in the write register");

  a_drop_registers_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_accept |=> !write_valid_q)
  else $error("ec_prog_store: write register filled without an accepted write");

  // The top level masks the request's valid while the block is in reset,
  // so the register is empty from the first edge in reset on, and so at
  // the release of every reset.
  a_no_request_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !prog_req_i.valid)
  else $error("ec_prog_store: write request while in reset");

  a_register_empty_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !write_valid_q)
  else $error("ec_prog_store: write register not empty in reset");

  // At most one bank is written per cycle, and only from the register.
  a_one_bank_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(bank_we) && (write_valid_q || bank_we == '0))
  else $error("ec_prog_store: bank write enables not one-hot");

  // No bank that either machine runs is ever written once started.
  a_active_bank_protected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    guard_started_i |-> !bank_we[a_bank_i] && !bank_we[b_bank_i])
  else $error("ec_prog_store: write reached an active bank");

  // The bank a pending switch will activate is never judged writable; a
  // write accepted before the capture may still land (cycle 0).
  a_pending_bank_protected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    guard_pending_i && write_accept |-> prog_req_i.bank != guard_pending_bank_i)
  else $error("ec_prog_store: write to the pending bank accepted");

  // An accepted write lands in its bank and no other bank changes, in reset
  // too (the arrays and the register have no reset).
  for (genvar b = 0; b < ec_pkg::NBANKS; b++) begin : gen_bank_check
    a_write_lands_in_bank :
    assert property (@(posedge clk_i)
      bank_we[b]
      |=> gen_bank[b].u_bank.mem_q[$past(write_addr_q)] == $past(write_data_q))
    else $error("ec_prog_store: accepted write not in bank %0d", b);

    a_bank_holds_without_write :
    assert property (@(posedge clk_i)
      !bank_we[b]
      |=> $stable(gen_bank[b].u_bank.mem_q))
    else $error("ec_prog_store: bank %0d changed without a write", b);
  end
  // verilog_format: on
`endif

endmodule
