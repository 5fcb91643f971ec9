// Pipelined engine of echo-check: sy-I of the Bronstein–Talcott pipelined-CPU
// stuttering proof (Nqthm-1992 event script, 1994). EX fetches, bypasses and
// computes; P3 and P2 carry; RT retires and writes the register file; BR
// redirects pc and squashes the four younger slots.
module ec_pipe #(
    parameter ec_pkg::ec_cfg_t CFG = ec_pkg::EC_CFG_DEFAULT
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            fetch_stop_i,
    input  logic            load_i,
    input  ec_pkg::pc_t     load_pc_i,
    input  logic            load_bank_i,
    input  logic            clear_i,
    output logic            imem_bank_o,
    output ec_pkg::pc_t     imem_addr_o,
    input  ec_pkg::instr_t  imem_data_i,
    input  ec_pkg::in_vec_t in_sample_i,
    output ec_pkg::retire_t retire_o,
    output ec_pkg::pc_t     vpc_o,
    output logic            br_taken_o
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  ec_pkg::pc_t           pc_q;
  logic                  bank_q;
  ec_pkg::pipe_slot_t    p3_q;
  ec_pkg::pipe_slot_t    p2_q;
  ec_pkg::pipe_slot_t    rt_q;
  logic                  br_taken_q;
  ec_pkg::pc_t           br_target_q;

  // ---------------------------------------------------------------------------
  // EX: decode the store word, select the operand, ALU
  // ---------------------------------------------------------------------------
  ec_pkg::instr_fields_t ex_instr;
  ec_pkg::data_t         ex_in_operand;
  ec_pkg::data_t         ex_operand;
  ec_pkg::data_t         ex_result;
  logic                  ex_zero;
  ec_pkg::data_t         rf_rdata;

  assign ex_instr      = ec_pkg::decode(imem_data_i);
  assign imem_addr_o   = pc_q;
  assign imem_bank_o   = bank_q;
  assign ex_in_operand = in_sample_i[ec_pkg::in_index(ex_instr.ra)];

  // Writer flags depend on registered state only, so they settle before the
  // store word arrives; the late read address then only meets one 5-bit
  // compare per slot before the one-hot operand select.
  logic p3_writer;
  logic p2_writer;
  logic rt_writer;
  logic p3_hit;
  logic p2_hit;
  logic rt_hit;
  logic sel_in;
  logic sel_p3;
  logic sel_p2;
  logic sel_rt;
  logic sel_rf;

  assign p3_writer = p3_q.valid && ec_pkg::is_writable(p3_q.wa);
  assign p2_writer = p2_q.valid && ec_pkg::is_writable(p2_q.wa);
  assign rt_writer = rt_q.valid && ec_pkg::is_writable(rt_q.wa);
  assign p3_hit = p3_writer && (p3_q.wa == ex_instr.ra);
  assign p2_hit = p2_writer && (p2_q.wa == ex_instr.ra);
  assign rt_hit = rt_writer && (rt_q.wa == ex_instr.ra);

  // A writer never holds an IN address, so sel_in excludes every hit by
  // construction; the rest is newest writer first.
  assign sel_in = ec_pkg::is_in_addr(ex_instr.ra);
  assign sel_p3 = p3_hit;
  assign sel_p2 = p2_hit && !p3_hit;
  assign sel_rt = rt_hit && !p3_hit && !p2_hit;
  assign sel_rf = !sel_in && !p3_hit && !p2_hit && !rt_hit;

  assign ex_operand = ({ec_pkg::DATA_W{sel_in}} & ex_in_operand)
                    | ({ec_pkg::DATA_W{sel_p3}} & p3_q.wd)
                    | ({ec_pkg::DATA_W{sel_p2}} & p2_q.wd)
                    | ({ec_pkg::DATA_W{sel_rt}} & rt_q.wd)
                    | ({ec_pkg::DATA_W{sel_rf}} & rf_rdata);

  ec_alu u_alu (
      .func_i   (ex_instr.func),
      .operand_i(ex_operand),
      .imm_i    (ex_instr.imm),
      .result_o (ex_result),
      .zero_o   (ex_zero)
  );

  // ---------------------------------------------------------------------------
  // Squash and slot transfer
  // ---------------------------------------------------------------------------
  // A taken branch in BR squashes every younger slot on its way to the next
  // stage; a stopped fetch turns EX into a bubble. Control fields of an
  // invalid slot are forced to zero so that nothing read from an unloaded
  // store reaches control state; data fields load unconditionally.
  logic               squash;
  logic               ex_valid;
  ec_pkg::pipe_slot_t p3_d;
  ec_pkg::pipe_slot_t p2_d;
  ec_pkg::pipe_slot_t rt_d;

  assign squash   = br_taken_q;
  assign ex_valid = !fetch_stop_i && !squash;

  always_comb begin
    p3_d.valid      = ex_valid;
    p3_d.wa         = ex_valid ? ex_instr.wa : '0;
    p3_d.wd         = ex_result;
    p3_d.zero       = ex_valid && ex_zero;
    p3_d.target     = ex_valid ? ex_instr.target : '0;
    p3_d.in_operand = ex_in_operand;
  end

  // One slot moving down a stage: a squash invalidates it and zeroes its
  // control fields; data fields pass unchanged.
  function automatic ec_pkg::pipe_slot_t advance_slot(input ec_pkg::pipe_slot_t slot,
                                                      input logic squash_slot);
    ec_pkg::pipe_slot_t next;
    next        = slot;
    next.valid  = slot.valid && !squash_slot;
    next.wa     = next.valid ? slot.wa : '0;
    next.zero   = next.valid && slot.zero;
    next.target = next.valid ? slot.target : '0;
    return next;
  endfunction

  assign p2_d = advance_slot(p3_q, squash);
  assign rt_d = advance_slot(p2_q, squash);

  // Data fields are reset as well so that each slot register is written by a
  // single always_ff; their reset value is never used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_q <= '0;
      p2_q <= '0;
      rt_q <= '0;
    end else begin
      p3_q <= p3_d;
      p2_q <= p2_d;
      rt_q <= rt_d;
    end
  end

  // ---------------------------------------------------------------------------
  // RT: retire and write the register file
  // ---------------------------------------------------------------------------
  logic            rf_we;
  ec_pkg::rf_idx_t rf_waddr;
  ec_pkg::rf_idx_t rf_raddr;

  assign retire_o.valid      = rt_q.valid && !squash;
  assign retire_o.wa         = rt_q.wa;
  assign retire_o.wd         = rt_q.wd;
  assign retire_o.zero       = rt_q.zero;
  assign retire_o.in_operand = rt_q.in_operand;
  // BR's taken flag goes to the checker, which resolves the same branch.
  assign br_taken_o          = br_taken_q;

  assign rf_we               = retire_o.valid && ec_pkg::is_writable(rt_q.wa);
  assign rf_waddr            = ec_pkg::rf_index(rt_q.wa);
  assign rf_raddr            = ec_pkg::rf_index(ex_instr.ra);

  ec_regarray #(
      .DEPTH      (ec_pkg::RF_DEPTH),
      .WIDTH      (ec_pkg::DATA_W),
      .NUM_READ   (1),
      .HAS_RESET  (1'b1),
      .RESET_VALUE(ec_pkg::rf_reset_values(CFG))
  ) u_rf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .we_i   (rf_we),
      .waddr_i(rf_waddr),
      .wdata_i(rt_q.wd),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata)
  );

  // ---------------------------------------------------------------------------
  // BR: resolve the retired branch
  // ---------------------------------------------------------------------------
  logic retire_taken;

  assign retire_taken = retire_o.valid && rt_q.zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      br_taken_q  <= 1'b0;
      br_target_q <= '0;
    end else begin
      br_taken_q  <= retire_taken;
      br_target_q <= retire_taken ? rt_q.target : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch pc and bank
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q <= '0;
    end else if (load_i) begin
      pc_q <= load_pc_i;
    end else if (br_taken_q) begin
      pc_q <= br_target_q;
    end else if (!fetch_stop_i) begin
      pc_q <= pc_q + ec_pkg::pc_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
    end else if (load_i) begin
      bank_q <= load_bank_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Virtual PC
  // ---------------------------------------------------------------------------
  ec_vpc u_vpc (
      .pc_i       (pc_q),
      .br_taken_i (br_taken_q),
      .br_target_i(br_target_q),
      .valid_p3_i (p3_q.valid),
      .valid_p2_i (p2_q.valid),
      .valid_rt_i (rt_q.valid),
      .vpc_o      (vpc_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Ghost PCs of the slots: the PC each instruction was fetched at. The
  // virtual PC rests on the valid slots sitting at consecutive PCs that end
  // at pc - 1, whatever bubbles lie between them.
  ec_pkg::pc_t p3_pc_q;
  ec_pkg::pc_t p2_pc_q;
  ec_pkg::pc_t rt_pc_q;
  ec_pkg::pc_t p3_expect_pc;
  ec_pkg::pc_t p2_expect_pc;
  ec_pkg::pc_t rt_expect_pc;
  ec_pkg::pc_t next_retire_pc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_pc_q <= '0;
      p2_pc_q <= '0;
      rt_pc_q <= '0;
    end else begin
      p3_pc_q <= pc_q;
      p2_pc_q <= p3_pc_q;
      rt_pc_q <= p2_pc_q;
    end
  end

  // Each valid slot below P3 is one PC older than the next valid slot above.
  assign p3_expect_pc = pc_q - 1'b1;
  assign p2_expect_pc = p3_expect_pc - ec_pkg::pc_t'(p3_q.valid);
  assign rt_expect_pc = p2_expect_pc - ec_pkg::pc_t'(p2_q.valid);

  always_comb begin
    if (rt_q.valid) begin
      next_retire_pc = rt_pc_q;
    end else if (p2_q.valid) begin
      next_retire_pc = p2_pc_q;
    end else if (p3_q.valid) begin
      next_retire_pc = p3_pc_q;
    end else begin
      next_retire_pc = pc_q;
    end
  end

  default clocking pipe_clock @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A load is only legal into a drained pipe with fetch stopped.
  a_load_drained :
  assert property (load_i |-> fetch_stop_i && !p3_q.valid && !p2_q.valid && !rt_q.valid
      && !br_taken_q);

  // An invalid slot is the reference's no-address: control fields all zero.
  a_p3_invalid_zero :
  assert property (!p3_q.valid |-> p3_q.wa == '0 && !p3_q.zero && p3_q.target == '0);
  a_p2_invalid_zero :
  assert property (!p2_q.valid |-> p2_q.wa == '0 && !p2_q.zero && p2_q.target == '0);
  a_rt_invalid_zero :
  assert property (!rt_q.valid |-> rt_q.wa == '0 && !rt_q.zero && rt_q.target == '0);
  a_br_not_taken_zero :
  assert property (!br_taken_q |-> br_target_q == '0);

  // A taken branch squashes the four younger slots: the next P3, P2, RT and
  // BR are empty, and nothing retires for exactly the four stutter cycles.
  a_squash_empties :
  assert property (br_taken_q |=> !p3_q.valid && !p2_q.valid && !rt_q.valid && !br_taken_q);
  a_branch_penalty :
  assert property (br_taken_q |-> (!retire_o.valid) [* ec_pkg::BRANCH_PENALTY]);

  // A retired zero result is the one source of a taken branch.
  a_branch_resolves :
  assert property (##1 br_taken_q == $past(retire_o.valid && rt_q.zero));

  // pc priority: load, redirect, advance, hold; bank changes only on load.
  a_pc_load :
  assert property (load_i |=> pc_q == $past(load_pc_i) && bank_q == $past(load_bank_i));
  a_pc_redirect :
  assert property (!load_i && br_taken_q |=> pc_q == $past(br_target_q));
  a_pc_advance :
  assert property (!load_i && !br_taken_q && !fetch_stop_i |=> pc_q == $past(pc_q) + 1'b1);
  a_pc_hold :
  assert property (!load_i && !br_taken_q && fetch_stop_i |=> $stable(pc_q));
  a_bank_hold :
  assert property (!load_i |=> $stable(bank_q));

  // A slot enters P3 valid exactly when fetch ran without a squash.
  a_p3_valid_entry :
  assert property (##1 p3_q.valid == $past(!fetch_stop_i && !br_taken_q));

  // The operand comes from exactly one source.
  a_operand_onehot :
  assert property ($onehot({sel_in, sel_p3, sel_p2, sel_rt, sel_rf}));

  // Valid slots sit at consecutive PCs ending at pc - 1; the virtual PC is
  // the PC of the next slot to retire, or pc when none is in flight.
  a_p3_slot_pc :
  assert property (p3_q.valid |-> p3_pc_q == p3_expect_pc);
  a_p2_slot_pc :
  assert property (p2_q.valid |-> p2_pc_q == p2_expect_pc);
  a_rt_slot_pc :
  assert property (rt_q.valid |-> rt_pc_q == rt_expect_pc);
  a_vpc_next_retire :
  assert property (!br_taken_q |-> vpc_o == next_retire_pc);
  a_vpc_taken :
  assert property (br_taken_q |-> vpc_o == br_target_q);

  // Control state is never unknown out of reset.
  a_control_known :
  assert property (!$isunknown({pc_q, bank_q, p3_q.valid, p2_q.valid, rt_q.valid, br_taken_q}));
`endif

endmodule
