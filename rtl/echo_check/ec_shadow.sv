// echo-check checker: the unpipelined specification machine (sy-S). It runs
// each retirement of the pipeline on its own PC, bank select, register file
// and ALU, compares write address, data, zero flag and PC; only a checked
// retirement may write an output port.
module ec_shadow #(
    parameter ec_pkg::ec_cfg_t CFG = ec_pkg::EC_CFG_DEFAULT
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         load_i,
    input  ec_pkg::pc_t                                  load_pc_i,
    input  logic                                         load_bank_i,
    input  logic                                         clear_i,
    output logic                                         imem_bank_o,
    output ec_pkg::pc_t                                  imem_addr_o,
    input  ec_pkg::instr_t                               imem_data_i,
    input  ec_pkg::retire_t                              retire_i,
    input  ec_pkg::pc_t                                  vpc_i,
    input  logic                                         br_taken_i,
    output ec_pkg::fault_cause_t                         mismatch_o,
    output logic                                         out_we_o,
    output logic                 [ec_pkg::OUT_IDX_W-1:0] out_idx_o,
    output ec_pkg::data_t                                out_data_o
);

  localparam int unsigned RF_READ_PORTS = 1;

  ec_pkg::pc_t                                                     pc_q;
  ec_pkg::pc_t                                                     pc_d;
  logic                                                            bank_q;
  logic                                                            bank_d;
  logic                                                            taken_q;

  ec_pkg::instr_fields_t                                           instr;
  logic                  [RF_READ_PORTS-1:0][ec_pkg::RF_IDX_W-1:0] rf_raddr;
  logic                  [RF_READ_PORTS-1:0][  ec_pkg::DATA_W-1:0] rf_rdata;
  ec_pkg::rf_idx_t                                                 rf_waddr;
  logic                                                            rf_we;
  ec_pkg::data_t                                                   operand;
  ec_pkg::data_t                                                   result;
  logic                                                            result_zero;
  ec_pkg::fault_cause_t                                            mismatch;
  logic                                                            data_differs;
  logic                                                            zero_differs;
  logic                                                            agree;

  // ---------------------------------------------------------------------------
  // Execute the instruction at (bank, PC): read port B of the program store
  // ---------------------------------------------------------------------------
  assign instr = ec_pkg::decode(imem_data_i);
  assign rf_raddr[0] = ec_pkg::rf_index(instr.ra);

  // An IN operand is the value the pipeline's slot saw: both machines share
  // the one input sample, so the checker takes it from the retire slot.
  assign operand = ec_pkg::is_in_addr(instr.ra) ? retire_i.in_operand : rf_rdata[0];

  ec_alu u_alu (
      .func_i   (instr.func),
      .operand_i(operand),
      .imm_i    (instr.imm),
      .result_o (result),
      .zero_o   (result_zero)
  );

  // ---------------------------------------------------------------------------
  // Compare with the retire slot; the PC is compared in every cycle but the
  // load cycle. Both PCs are overwritten at that edge with the pipe empty,
  // so the compare there guards nothing, and a checker left behind by an
  // earlier fault would otherwise block the clearing switch meant to end it.
  // ---------------------------------------------------------------------------
  // The zero flag travels beside the data and decides the branch; an upset
  // in it alone would change only when later results appear (a zero-result
  // branch to pc + 1), so it is compared with the data.
  assign data_differs = result != retire_i.wd;
  assign zero_differs = result_zero != retire_i.zero;

  // The checker resolves each branch it executes from its own zero flag, as
  // BR does one cycle after RT. BR's taken flag is the one pipeline flop
  // whose upset could replay or skip a stretch of program with vpc still
  // equal to the checker's PC (a spurious redirect to the PC the checker
  // holds), so it is compared with the checker's own, as part of the PC
  // compare.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= retire_i.valid && result_zero;
    end
  end

  always_comb begin
    mismatch                 = '0;
    mismatch.wa_mismatch     = retire_i.valid && (instr.wa != retire_i.wa);
    mismatch.wd_mismatch     = retire_i.valid && (data_differs || zero_differs);
    mismatch.pc_mismatch     = !load_i && ((pc_q != vpc_i) || (taken_q != br_taken_i));
    mismatch.switch_mismatch = 1'b0;
  end

  assign agree = retire_i.valid && (mismatch == '0);

  // ---------------------------------------------------------------------------
  // Shadow register file: written with the checker's own result on every
  // retirement. The write and the PC step need not wait for the compare: a
  // mismatch latches the fault, which holds until a clearing load or a reset
  // reloads both machines, so only the output-port write is gated by it.
  // ---------------------------------------------------------------------------
  assign rf_we = retire_i.valid && ec_pkg::is_writable(instr.wa);
  assign rf_waddr = ec_pkg::rf_index(instr.wa);

  ec_regarray #(
      .DEPTH      (ec_pkg::RF_DEPTH),
      .WIDTH      (ec_pkg::DATA_W),
      .NUM_READ   (RF_READ_PORTS),
      .HAS_RESET  (1'b1),
      .RESET_VALUE(ec_pkg::rf_reset_values(CFG))
  ) u_rf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .we_i   (rf_we),
      .waddr_i(rf_waddr),
      .wdata_i(result),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata)
  );

  // ---------------------------------------------------------------------------
  // PC and bank: a load wins over a step; the PC steps on every retirement
  // ---------------------------------------------------------------------------
  always_comb begin
    pc_d   = pc_q;
    bank_d = bank_q;
    if (load_i) begin
      pc_d   = load_pc_i;
      bank_d = load_bank_i;
    end else if (retire_i.valid) begin
      pc_d = result_zero ? instr.target : pc_q + ec_pkg::pc_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q   <= '0;
      bank_q <= 1'b0;
    end else begin
      pc_q   <= pc_d;
      bank_q <= bank_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign imem_addr_o = pc_q;
  assign imem_bank_o = bank_q;
  assign mismatch_o  = mismatch;
  assign out_we_o    = agree && ec_pkg::is_out_addr(instr.wa);
  assign out_idx_o   = ec_pkg::out_index(instr.wa);
  assign out_data_o  = result;

`ifndef SYNTHESIS
  // A checked write never leaves in a cycle with any mismatch.
  a_no_write_on_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_we_o |-> (mismatch_o == '0));

  // A checked write comes only from a retirement.
  a_write_needs_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_we_o |-> retire_i.valid);

  // The PC moves only on a retirement or a load, the bank only on a load.
  // verilog_format: off
  a_pc_steps_on_retire_or_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !retire_i.valid && !load_i |=> $stable(pc_q));
  // verilog_format: on

  a_bank_changes_on_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_i |=> $stable(bank_q));

  // A load takes the given PC and bank at its edge.
  // verilog_format: off
  a_load_takes_pc_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |=> (pc_q == $past(load_pc_i)) && (bank_q == $past(load_bank_i)));
  // verilog_format: on

`endif

endmodule
