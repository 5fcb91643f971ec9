// echo-check top level: a self-checking control sequencer. The pipelined
// engine (sy-I) and the checker (sy-S) share one program store and one input
// sample; two switch controller copies, a fault latch and voted output ports
// make sure only checked results reach the pins.
module echo_check #(
    parameter ec_pkg::ec_cfg_t CFG = ec_pkg::EC_CFG_DEFAULT,
    parameter type prog_req_t = ec_pkg::prog_req_t,
    parameter type cfg_req_t = ec_pkg::cfg_req_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  prog_req_t            prog_req_i,
    output logic                 prog_err_o,
    input  cfg_req_t             cfg_req_i,
    output logic                 cfg_ack_o,
    input  ec_pkg::in_vec_t      in_i,
    output ec_pkg::out_vec_t     out_o,
    output logic                 fault_o,
    output ec_pkg::fault_cause_t fault_cause_o
);

  // Synchronized reset: asserted asynchronously, released on the clock. The
  // ready flag, a second vote of the same synchronizer's chains whose output
  // is data, rises with the release and gates the store's write path, which
  // has no reset of its own.
  logic                                           rst_sync_n;
  logic                                           rst_ready;
  prog_req_t                                      store_req;

  // Input sample shared by both machines.
  ec_pkg::in_vec_t                                in_sample_q;

  // Pipeline and its store port A.
  logic                                           pipe_bank;
  ec_pkg::pc_t                                    pipe_addr;
  ec_pkg::instr_t                                 pipe_data;
  ec_pkg::retire_t                                pipe_retire;
  ec_pkg::pc_t                                    pipe_vpc;
  logic                                           pipe_br_taken;
  logic                                           pipe_fetch_stop;

  // Checker and its store port B.
  logic                                           shadow_bank;
  ec_pkg::pc_t                                    shadow_addr;
  ec_pkg::instr_t                                 shadow_data;
  ec_pkg::fault_cause_t                           shadow_mismatch;
  logic                                           shadow_out_we;
  logic                   [ec_pkg::OUT_IDX_W-1:0] shadow_out_idx;
  ec_pkg::data_t                                  shadow_out_data;

  // Switch controller copy A (pipeline).
  logic                                           sw_a_ack;
  logic                                           sw_a_fetch_stop;
  logic                                           sw_a_load;
  ec_pkg::pc_t                                    sw_a_load_pc;
  logic                                           sw_a_load_bank;
  logic                                           sw_a_clear;
  logic                                           sw_a_pending;
  logic                                           sw_a_pending_bank;
  logic                                           sw_a_started;
  ec_pkg::switch_status_t                         sw_a_status;

  // Switch controller copy B (checker and store guard).
  logic                                           sw_b_ack;
  logic                                           sw_b_fetch_stop;
  logic                                           sw_b_load;
  ec_pkg::pc_t                                    sw_b_load_pc;
  logic                                           sw_b_load_bank;
  logic                                           sw_b_clear;
  logic                                           sw_b_pending;
  logic                                           sw_b_pending_bank;
  logic                                           sw_b_started;
  ec_pkg::switch_status_t                         sw_b_status;

  // Store guard, from both switch copies.
  logic                                           guard_started;
  logic                                           guard_pending;
  logic                                           guard_pending_bank;

  // Fault path.
  logic                                           recovery_load;
  ec_pkg::switch_status_t                         sw_a_compared;
  ec_pkg::switch_status_t                         sw_b_compared;
  logic                                           switch_mismatch;
  logic                                           bank_mismatch;
  logic                                           fault_latched;
  ec_pkg::fault_cause_t                           fault_mismatch;
  logic                   [                  1:0] fault_clear;
  logic                                           out_safe;

  // ---------------------------------------------------------------------------
  // Reset synchronizer
  // ---------------------------------------------------------------------------
  // One synchronizer of rst_ni: the ready flag is a vote of its own chains, so
  // the write path and the block leave reset at the same edge. The write path
  // takes the flag as data from the chain flops' vote, not from a reset pin.
  ec_rst_sync u_rst_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rst_no (rst_sync_n),
      .ready_o(rst_ready)
  );

  // ---------------------------------------------------------------------------
  // Input sample: an instruction in EX reads the value in_i had a cycle before
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      in_sample_q <= '0;
    end else begin
      in_sample_q <= in_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Program store: port A for the pipeline, port B for the checker
  // ---------------------------------------------------------------------------
  // A block in reset ignores its inputs: a program write is dropped, with no
  // error pulse, until the ready flag rises with the release.
  always_comb begin
    store_req       = prog_req_i;
    store_req.valid = prog_req_i.valid && rst_ready;
  end

  // The guard takes the protective side of the two switch copies where one
  // flag is enough: started and pending are ORed. The pending bank is one
  // bank, B's while B is pending, else A's; an upset in it can open the
  // guard until the load, while fault_o is high.
  assign guard_started      = sw_a_started || sw_b_started;
  assign guard_pending      = sw_a_pending || sw_b_pending;
  assign guard_pending_bank = sw_b_pending ? sw_b_pending_bank : sw_a_pending_bank;

  ec_prog_store #(
      .prog_req_t(prog_req_t)
  ) u_store (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .prog_req_i          (store_req),
      .prog_err_o          (prog_err_o),
      .a_bank_i            (pipe_bank),
      .a_addr_i            (pipe_addr),
      .a_data_o            (pipe_data),
      .b_bank_i            (shadow_bank),
      .b_addr_i            (shadow_addr),
      .b_data_o            (shadow_data),
      .guard_started_i     (guard_started),
      .guard_pending_i     (guard_pending),
      .guard_pending_bank_i(guard_pending_bank)
  );

  // ---------------------------------------------------------------------------
  // Pipelined engine (sy-I): fetch stops for a switch, in either copy, or a
  // latched fault
  // ---------------------------------------------------------------------------
  assign pipe_fetch_stop = sw_a_fetch_stop || sw_b_fetch_stop || fault_latched;

  ec_pipe #(
      .CFG(CFG)
  ) u_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .fetch_stop_i(pipe_fetch_stop),
      .load_i      (sw_a_load),
      .load_pc_i   (sw_a_load_pc),
      .load_bank_i (sw_a_load_bank),
      .clear_i     (sw_a_clear),
      .imem_bank_o (pipe_bank),
      .imem_addr_o (pipe_addr),
      .imem_data_i (pipe_data),
      .in_sample_i (in_sample_q),
      .retire_o    (pipe_retire),
      .vpc_o       (pipe_vpc),
      .br_taken_o  (pipe_br_taken)
  );

  // ---------------------------------------------------------------------------
  // Checker (sy-S)
  // ---------------------------------------------------------------------------
  ec_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .load_i     (sw_b_load),
      .load_pc_i  (sw_b_load_pc),
      .load_bank_i(sw_b_load_bank),
      .clear_i    (sw_b_clear),
      .imem_bank_o(shadow_bank),
      .imem_addr_o(shadow_addr),
      .imem_data_i(shadow_data),
      .retire_i   (pipe_retire),
      .vpc_i      (pipe_vpc),
      .br_taken_i (pipe_br_taken),
      .mismatch_o (shadow_mismatch),
      .out_we_o   (shadow_out_we),
      .out_idx_o  (shadow_out_idx),
      .out_data_o (shadow_out_data)
  );

  // ---------------------------------------------------------------------------
  // Switch controllers: copy A loads the pipeline, copy B the checker; both
  // stop fetch and guard the store
  // ---------------------------------------------------------------------------
  ec_switch_ctrl #(
      .cfg_req_t(cfg_req_t)
  ) u_switch_a (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .cfg_req_i     (cfg_req_i),
      .ack_o         (sw_a_ack),
      .fetch_stop_o  (sw_a_fetch_stop),
      .load_o        (sw_a_load),
      .load_pc_o     (sw_a_load_pc),
      .load_bank_o   (sw_a_load_bank),
      .clear_o       (sw_a_clear),
      .pending_o     (sw_a_pending),
      .pending_bank_o(sw_a_pending_bank),
      .started_o     (sw_a_started),
      .status_o      (sw_a_status)
  );

  ec_switch_ctrl #(
      .cfg_req_t(cfg_req_t)
  ) u_switch_b (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .cfg_req_i     (cfg_req_i),
      .ack_o         (sw_b_ack),
      .fetch_stop_o  (sw_b_fetch_stop),
      .load_o        (sw_b_load),
      .load_pc_o     (sw_b_load_pc),
      .load_bank_o   (sw_b_load_bank),
      .clear_o       (sw_b_clear),
      .pending_o     (sw_b_pending),
      .pending_bank_o(sw_b_pending_bank),
      .started_o     (sw_b_started),
      .status_o      (sw_b_status)
  );

  // One upset in either copy can only withhold the ack, and it is flagged.
  assign cfg_ack_o = sw_a_ack && sw_b_ack;

  // Recovery load: both copies load while a fault is latched. The state an
  // upset left different and that only a load rewrites (the started flags,
  // the machines' bank selects) is not compared in that cycle, so that the
  // clearing switch meant to end the fault can clear it; both are rewritten
  // at that edge. Without a latched fault a difference in a load cycle is a
  // new upset: there it still counts, since in that cycle it steers the
  // store's guard.
  assign recovery_load = sw_a_load && sw_b_load && fault_latched;

  always_comb begin
    sw_a_compared = sw_a_status;
    sw_b_compared = sw_b_status;
    if (recovery_load) begin
      sw_a_compared.started = 1'b0;
      sw_b_compared.started = 1'b0;
    end
  end

  assign switch_mismatch = sw_a_compared != sw_b_compared;

  // ---------------------------------------------------------------------------
  // Fault latch
  // ---------------------------------------------------------------------------
  // The two machines' bank selects never differ without an upset (both load
  // together); a difference counts with the PC, as the bank is part of where
  // each machine fetches. Compared in every cycle but a recovery load.
  assign bank_mismatch   = !recovery_load && (pipe_bank != shadow_bank);

  always_comb begin
    fault_mismatch                 = shadow_mismatch;
    fault_mismatch.pc_mismatch     = shadow_mismatch.pc_mismatch || bank_mismatch;
    fault_mismatch.switch_mismatch = shadow_mismatch.switch_mismatch || switch_mismatch;
  end

  assign fault_clear = {sw_b_clear, sw_a_clear};

  ec_fault_ctrl u_fault (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .mismatch_i   (fault_mismatch),
      .clear_i      (fault_clear),
      .fault_o      (fault_latched),
      .fault_cause_o(fault_cause_o)
  );

  // A switch copy upset shows on cfg_ack_o in its own cycle (ack is a decode
  // of each copy's state), one cycle before the latch could rise, so the live
  // compare of the copies raises fault_o in that cycle too. The latch is set
  // at the same edge and holds fault_o from then on.
  assign fault_o  = fault_latched || switch_mismatch;

  // ---------------------------------------------------------------------------
  // Output ports: safe in the mismatching cycle already, while faulted and at
  // a clearing load
  // ---------------------------------------------------------------------------
  assign out_safe = fault_latched || (fault_mismatch != '0) || sw_a_clear || sw_b_clear;

  ec_out_ports #(
      .CFG(CFG)
  ) u_out (
      .clk_i (clk_i),
      .rst_ni(rst_sync_n),
      .we_i  (shadow_out_we),
      .idx_i (shadow_out_idx),
      .data_i(shadow_out_data),
      .safe_i(out_safe),
      .out_o (out_o)
  );

`ifndef SYNTHESIS
  logic out_commit;
  logic sw_outputs_differ;

  // A checked write that the output ports take.
  assign out_commit = shadow_out_we && !out_safe;

  // Every output of a switch copy is a decode of its status, so any output
  // difference between the copies shows as a switch mismatch.
  assign sw_outputs_differ = (sw_a_ack != sw_b_ack) || (sw_a_fetch_stop != sw_b_fetch_stop)
      || (sw_a_load != sw_b_load) || (sw_a_load_pc != sw_b_load_pc)
      || (sw_a_load_bank != sw_b_load_bank) || (sw_a_clear != sw_b_clear)
      || (sw_a_pending != sw_b_pending) || (sw_a_pending_bank != sw_b_pending_bank)
      || (!recovery_load && (sw_a_started != sw_b_started));

  a_switch_compare_covers_outputs :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) sw_outputs_differ |-> switch_mismatch);

  // A block in reset writes nothing into the program store.
  a_no_program_write_in_reset :
  assert property (@(posedge clk_i) !rst_sync_n |-> !store_req.valid);

  // While the fault is latched the pins hold SAFE_OUT from the next cycle on:
  // the mismatch that set the latch was committed as safe one cycle earlier.
  a_safe_while_fault :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      fault_latched |=> (out_o == CFG.safe_out));

  // No checked write reaches the ports while faulted or mismatching.
  a_no_write_while_fault :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) fault_latched |-> !out_commit);

  a_no_write_on_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) (fault_mismatch != '0) |-> !out_commit);

  // Any mismatch latches the fault at the end of its cycle.
  a_mismatch_latches :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) (fault_mismatch != '0) |=> fault_latched);

  // verilog_format: off
  // cfg_ack_o falls early (valid still high, no release seen) only through a
  // switch copy upset, and then fault_o is already high in that cycle.
  a_ack_drop_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
    $fell(cfg_ack_o) && $past(cfg_req_i.valid) && !$past(sw_a_status.released) |-> fault_o);
  // verilog_format: on

  // verilog_format: off
  // The pins change only on a checked write or a move to the safe value, two
  // cycles later (commit, then the copies).
  a_out_only_on_commit :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
    !shadow_out_we && !out_safe |=> ##1 $stable(out_o));

  // A checked write retiring in cycle t shows on its pin in cycle t + 2.
  a_out_commit_lands :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
    out_commit |=> ##1 out_o[$past(shadow_out_idx, 2)] == $past(shadow_out_data, 2));

  // A mismatch, a latched fault or a clearing load in cycle t sends every
  // pin to SAFE_OUT in cycle t + 2.
  a_safe_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
    out_safe |=> ##1 out_o == CFG.safe_out);
  // verilog_format: on

  // No new fetch while the fault is latched; in-flight slots still drain.
  a_fetch_stop_on_fault :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) fault_latched |-> pipe_fetch_stop);
`endif

endmodule
