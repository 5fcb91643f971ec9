// Proof harness of echo-check: the program store, the pipeline with its
// virtual PC and the checker, wired as the top level wires them, under free
// inputs and the switch's and the store's rules. Ghost slot PCs and the
// specification machine of ec_spec_pkg, independent of the design, give the
// invariants that make "the checker never reports a mismatch" inductive.
module ec_core_formal #(
    parameter ec_pkg::ec_cfg_t CFG = '{
        safe_out: {16'h8007, 16'h0106, 16'h7005, 16'h0004, 16'hff03, 16'h0002, 16'h0f01, 16'h5a00}
    }
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              fetch_stop_i,
    input logic              load_i,
    input ec_pkg::pc_t       load_pc_i,
    input logic              load_bank_i,
    input logic              clear_i,
    input ec_pkg::prog_req_t prog_req_i,
    input logic              guard_pending_i,
    input logic              guard_pending_bank_i,
    input ec_pkg::in_vec_t   in_sample_i
);

  // Fetch-stop cycles before a load: the switch drains for four cycles.
  localparam int unsigned DRAIN = ec_pkg::DRAIN_CYCLES;
  localparam logic [2:0] DRAIN_COUNT = 3'(DRAIN);

  // ---------------------------------------------------------------------------
  // Design under proof, wired as in the top level
  // ---------------------------------------------------------------------------
  logic                                         pipe_bank;
  ec_pkg::pc_t                                  pipe_addr;
  ec_pkg::instr_t                               pipe_data;
  ec_pkg::retire_t                              pipe_retire;
  ec_pkg::pc_t                                  pipe_vpc;
  logic                                         pipe_br_taken;
  logic                                         shadow_bank;
  ec_pkg::pc_t                                  shadow_addr;
  ec_pkg::instr_t                               shadow_data;
  ec_pkg::fault_cause_t                         shadow_mismatch;
  logic                                         shadow_out_we;
  logic                 [ec_pkg::OUT_IDX_W-1:0] shadow_out_idx;
  ec_pkg::data_t                                shadow_out_data;
  logic                                         prog_err;
  logic                                         started_q;

  ec_prog_store #(
      .prog_req_t(ec_pkg::prog_req_t)
  ) u_store (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .prog_req_i          (prog_req_i),
      .prog_err_o          (prog_err),
      .a_bank_i            (pipe_bank),
      .a_addr_i            (pipe_addr),
      .a_data_o            (pipe_data),
      .b_bank_i            (shadow_bank),
      .b_addr_i            (shadow_addr),
      .b_data_o            (shadow_data),
      .guard_started_i     (started_q),
      .guard_pending_i     (guard_pending_i),
      .guard_pending_bank_i(guard_pending_bank_i)
  );

  ec_pipe #(
      .CFG(CFG)
  ) u_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fetch_stop_i(fetch_stop_i),
      .load_i      (load_i),
      .load_pc_i   (load_pc_i),
      .load_bank_i (load_bank_i),
      .clear_i     (clear_i),
      .imem_bank_o (pipe_bank),
      .imem_addr_o (pipe_addr),
      .imem_data_i (pipe_data),
      .in_sample_i (in_sample_i),
      .retire_o    (pipe_retire),
      .vpc_o       (pipe_vpc),
      .br_taken_o  (pipe_br_taken)
  );

  // One switch request drives both machines: the two switch copies agree
  // when there is no upset.
  ec_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (load_i),
      .load_pc_i  (load_pc_i),
      .load_bank_i(load_bank_i),
      .clear_i    (clear_i),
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
  // Environment: the switch's and the store's rules
  // ---------------------------------------------------------------------------
  // Formal-only first-cycle marker (initial values are honoured by the
  // solver, never by the design).
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Consecutive fetch-stop cycles before this one, saturating at the drain.
  logic [2:0] stop_count_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_count_q <= '0;
    end else if (!fetch_stop_i) begin
      stop_count_q <= '0;
    end else if (stop_count_q != DRAIN_COUNT) begin
      stop_count_q <= stop_count_q + 3'd1;
    end
  end

  // The engine has started at the edge that ends the first load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (load_i) begin
      started_q <= 1'b1;
    end
  end

  always_comb begin
    // The proof starts in reset.
    if (init_q) begin
      m_start_in_reset : assume (!rst_ni);
    end
    // Halted until the first switch.
    m_halted_before_start : assume (started_q || fetch_stop_i);
    // A load ends a drain: fetch stopped in this cycle and the four before.
    m_load_after_drain : assume (!load_i || (fetch_stop_i && stop_count_q == DRAIN_COUNT));
    // Clear comes only with a load.
    m_clear_with_load : assume (!clear_i || load_i);
`ifdef EC_FORMAL_NO_BUBBLE
    // The reference's setting: once started, fetch never stops, so an empty
    // slot only ever follows a taken branch.
    m_no_bubble_after_start : assume (!started_q || !fetch_stop_i);
`endif
  end

  // ---------------------------------------------------------------------------
  // Ghost state: the fetch PC and the in-operand each slot saw in EX, and the
  // branch the RT slot resolves into BR
  // ---------------------------------------------------------------------------
  ec_pkg::pc_t                                                  p3_pc_q;
  ec_pkg::pc_t                                                  p2_pc_q;
  ec_pkg::pc_t                                                  rt_pc_q;
  ec_pkg::data_t                                                p3_in_q;
  ec_pkg::data_t                                                p2_in_q;
  ec_pkg::data_t                                                rt_in_q;
  logic                                                         br_taken_exp_q;
  ec_pkg::pc_t                                                  br_target_exp_q;
  ec_pkg::instr_t                                               ex_word;
  ec_pkg::addr_t                                                ex_ra;

  // The program the pipeline's bank holds, read from the store's arrays.
  logic           [ec_pkg::PROG_DEPTH-1:0][ec_pkg::INSTR_W-1:0] prog_bank0;
  logic           [ec_pkg::PROG_DEPTH-1:0][ec_pkg::INSTR_W-1:0] prog_bank1;
  assign prog_bank0 = u_store.gen_bank[0].u_bank.mem_q;
  assign prog_bank1 = u_store.gen_bank[1].u_bank.mem_q;

  function automatic ec_pkg::instr_t prog_word(input ec_pkg::pc_t at);
    return u_pipe.bank_q ? prog_bank1[at] : prog_bank0[at];
  endfunction

  // The word fetched at a slot's PC reads an IN address.
  function automatic logic slot_reads_input(input ec_pkg::pc_t at);
    return ec_spec_pkg::spec_is_input(ec_spec_pkg::spec_read_addr(prog_word(at)));
  endfunction

  assign ex_word = prog_word(u_pipe.pc_q);
  assign ex_ra   = ec_spec_pkg::spec_read_addr(ex_word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_pc_q         <= '0;
      p2_pc_q         <= '0;
      rt_pc_q         <= '0;
      p3_in_q         <= '0;
      p2_in_q         <= '0;
      rt_in_q         <= '0;
      br_taken_exp_q  <= 1'b0;
      br_target_exp_q <= '0;
    end else begin
      p3_pc_q         <= u_pipe.pc_q;
      p2_pc_q         <= p3_pc_q;
      rt_pc_q         <= p2_pc_q;
      p3_in_q         <= in_sample_i[ec_spec_pkg::spec_input_index(ex_ra)];
      p2_in_q         <= p3_in_q;
      rt_in_q         <= p2_in_q;
      br_taken_exp_q  <= u_pipe.rt_q.valid && !u_pipe.br_taken_q && u_pipe.rt_q.zero;
      br_target_exp_q <= u_pipe.rt_q.target;
    end
  end

  // ---------------------------------------------------------------------------
  // Derived values of the invariants
  // ---------------------------------------------------------------------------
  ec_pkg::pipe_slot_t      p3;
  ec_pkg::pipe_slot_t      p2;
  ec_pkg::pipe_slot_t      rt;
  ec_pkg::pc_t             pc;
  logic                    br_taken;
  ec_pkg::pc_t             br_target;
  ec_pkg::rf_vec_t         rf_rt;
  ec_pkg::rf_vec_t         rf_p2;
  ec_pkg::rf_vec_t         rf_p3;
  ec_spec_pkg::spec_step_t exp_rt;
  ec_spec_pkg::spec_step_t exp_p2;
  ec_spec_pkg::spec_step_t exp_p3;
  ec_pkg::pc_t             vpc_spec;
  ec_pkg::pc_t             next_retire_pc;
  ec_pkg::pc_t             ivpc_reference;
  ec_pkg::rf_vec_t         rf_ex;
  ec_spec_pkg::spec_step_t exp_ex;
  ec_pkg::data_t           exp_ex_operand;
  ec_pkg::data_t           ex_in_sample;
  logic                    checks_on;

  assign p3 = u_pipe.p3_q;
  assign p2 = u_pipe.p2_q;
  assign rt = u_pipe.rt_q;
  assign pc = u_pipe.pc_q;
  assign br_taken = u_pipe.br_taken_q;
  assign br_target = u_pipe.br_target_q;
  assign checks_on = rst_ni && !init_q;

  // The reference's levels: RT reads the file, P2 the file updated by RT, P3
  // the file updated by RT and then P2.
  assign rf_rt = u_pipe.u_rf.mem_q;
  assign rf_p2 = ec_spec_pkg::spec_write(rf_rt, rt.valid, rt.wa, rt.wd);
  assign rf_p3 = ec_spec_pkg::spec_write(rf_p2, p2.valid, p2.wa, p2.wd);
  assign exp_rt = ec_spec_pkg::spec_execute(prog_word(rt_pc_q), rf_rt, rt.in_operand);
  assign exp_p2 = ec_spec_pkg::spec_execute(prog_word(p2_pc_q), rf_p2, p2.in_operand);
  assign exp_p3 = ec_spec_pkg::spec_execute(prog_word(p3_pc_q), rf_p3, p3.in_operand);

  // EX (level 4) reads the file updated by RT, P2 and then P3, or the input
  // sample for an IN address; this is what the three bypass muxes must give.
  assign rf_ex = ec_spec_pkg::spec_write(rf_p3, p3.valid, p3.wa, p3.wd);
  assign ex_in_sample = in_sample_i[ec_spec_pkg::spec_input_index(ex_ra)];
  assign exp_ex = ec_spec_pkg::spec_execute(ex_word, rf_ex, ex_in_sample);
  assign exp_ex_operand = ec_spec_pkg::spec_operand(ex_ra, rf_ex, ex_in_sample);

  // BR (level 0) holds the branch the specification resolves for the slot
  // that retired in the cycle before.
  logic        br_spec_taken_q;
  ec_pkg::pc_t br_spec_target_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      br_spec_taken_q  <= 1'b0;
      br_spec_target_q <= '0;
    end else begin
      br_spec_taken_q  <= rt.valid && !br_taken && exp_rt.zero;
      br_spec_target_q <= exp_rt.target;
    end
  end

  // Restated virtual PC and the reference's form.
  assign vpc_spec = ec_spec_pkg::spec_vpc(br_taken, br_target, pc, p3.valid, p2.valid, rt.valid);
  assign next_retire_pc = ec_spec_pkg::spec_next_retire_pc(
      br_taken, br_target, pc, p3.valid, p3_pc_q, p2.valid, p2_pc_q, rt.valid, rt_pc_q
  );
  assign ivpc_reference = br_taken ? br_target :
                          !p3.valid ? pc : !p2.valid ? pc - 6'd1 : !rt.valid ? pc - 6'd2 : pc - 6'd3;

  // ---------------------------------------------------------------------------
  // Properties: single expressions over current state and ghost registers
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checks_on) begin
`ifdef EC_FORMAL_MISMATCH
      // Without an upset the checker never reports a mismatch.
      a_no_mismatch : assert (shadow_mismatch == '0);
`endif

`ifdef EC_FORMAL_SLOT_PC
      // Restated virtual PC: each valid slot's fetch PC is pc minus the
      // number of valid slots from P3 down to and including it.
      a_p3_pc : assert (!p3.valid || p3_pc_q == pc - 6'd1);
      a_p2_pc : assert (!p2.valid || p2_pc_q == pc - 6'd1 - ec_pkg::pc_t'(p3.valid));
      a_rt_pc :
      assert (!rt.valid || rt_pc_q == pc - 6'd1 - ec_pkg::pc_t'(p3.valid) - ec_pkg::pc_t'(p2.valid));
      // ec_vpc computes the restated function, and that is the PC of the
      // next instruction to retire.
      a_vpc_function : assert (pipe_vpc == vpc_spec);
      a_vpc_next_retire : assert (pipe_vpc == next_retire_pc);
      // BR (level 0) holds the branch the RT slot resolved in the cycle
      // before: taken exactly when that slot retired with a zero result.
      a_br_taken : assert (br_taken == br_taken_exp_q);
      a_br_target : assert (!br_taken || br_target == br_target_exp_q);
      // Bubble and squashed slots carry zero control fields.
      a_p3_bubble : assert (p3.valid || (p3.wa == '0 && !p3.zero && p3.target == '0));
      a_p2_bubble : assert (p2.valid || (p2.wa == '0 && !p2.zero && p2.target == '0));
      a_rt_bubble : assert (rt.valid || (rt.wa == '0 && !rt.zero && rt.target == '0));
      // The drain empties the pipe from the newest slot on.
      a_drain_p3 : assert (stop_count_q < 3'd1 || !p3.valid);
      a_drain_p2 : assert (stop_count_q < 3'd2 || !p2.valid);
      a_drain_rt : assert (stop_count_q < 3'd3 || !rt.valid);
      a_drain_br : assert (stop_count_q < 3'd4 || !br_taken);
      // Nothing is in flight before the first start.
      a_empty_before_start : assert (started_q || !(p3.valid || p2.valid || rt.valid || br_taken));
      // The retire slot is RT unless BR squashes it.
      a_retire_valid : assert (pipe_retire.valid == (rt.valid && !br_taken));
      a_retire_fields :
      assert (!pipe_retire.valid ||
              (pipe_retire.wa == rt.wa && pipe_retire.wd == rt.wd &&
               pipe_retire.zero == rt.zero && pipe_retire.in_operand == rt.in_operand));
`endif

`ifdef EC_FORMAL_SHADOW_PC
      // The checker's PC is the virtual PC in every cycle.
      a_shadow_pc : assert (u_shadow.pc_q == pipe_vpc);
      // The checker resolves the same branch BR holds.
      a_shadow_taken : assert (u_shadow.taken_q == u_pipe.br_taken_q);
`endif

`ifdef EC_FORMAL_LEVELS
      // Per-level invariants, the reference's sy-i-inv-4 (EX) to sy-i-inv-1
      // (RT): each level holds what the specification computes at its fetch
      // PC from the register file updated by the older slots.
      // sy-i-inv-4, EX: operand (the bypass, the reference's yrd3), result,
      // zero flag, write address and target at pc. EX computes in every
      // cycle; a stopped or squashed fetch only drops the result.
      a_ex_level :
      assert (u_pipe.ex_operand == exp_ex_operand && u_pipe.ex_result == exp_ex.wd &&
              u_pipe.ex_zero == exp_ex.zero && u_pipe.ex_instr.wa == exp_ex.wa &&
              u_pipe.ex_instr.target == exp_ex.target);
      // sy-i-inv-3, P3; sy-i-inv-2, P2; sy-i-inv-1, RT: for a valid slot.
      a_rt_level :
      assert (!rt.valid ||
              (rt.wa == exp_rt.wa && rt.wd == exp_rt.wd &&
               rt.zero == exp_rt.zero && rt.target == exp_rt.target));
      a_p2_level :
      assert (!p2.valid ||
              (p2.wa == exp_p2.wa && p2.wd == exp_p2.wd &&
               p2.zero == exp_p2.zero && p2.target == exp_p2.target));
      a_p3_level :
      assert (!p3.valid ||
              (p3.wa == exp_p3.wa && p3.wd == exp_p3.wd &&
               p3.zero == exp_p3.zero && p3.target == exp_p3.target));
      // An IN read carries the sample it saw in EX.
      a_rt_in_operand :
      assert (!rt.valid || !slot_reads_input(rt_pc_q) || rt.in_operand == rt_in_q);
      a_p2_in_operand :
      assert (!p2.valid || !slot_reads_input(p2_pc_q) || p2.in_operand == p2_in_q);
      a_p3_in_operand :
      assert (!p3.valid || !slot_reads_input(p3_pc_q) || p3.in_operand == p3_in_q);
      // BR (level 0), which the reference's numbered invariants leave out:
      // taken and target are the specification's for the retired slot.
      a_br_level :
      assert (br_taken == br_spec_taken_q && (!br_taken || br_target == br_spec_target_q));
      // The two machines hold one architectural state.
      a_rf_equal : assert (u_shadow.u_rf.mem_q == u_pipe.u_rf.mem_q);
      a_bank_equal : assert (u_shadow.bank_q == u_pipe.bank_q);
`endif

`ifdef EC_FORMAL_NO_BUBBLE
      // Without drain bubbles an empty level has only empty levels below it
      // (the reference's "on the right also" lemmas for wa3 and wa2), which
      // is what its ivpc relies on.
      a_empty_p3_below : assert (p3.valid || !p2.valid);
      a_empty_p2_below : assert (p2.valid || !rt.valid);
`endif

`ifdef EC_FORMAL_IVPC_REFERENCE
      // The reference's virtual PC: fails on a drain bubble, and holds by
      // induction when fetch never stops after the start.
      a_ivpc_reference : assert (ivpc_reference == u_shadow.pc_q);
`endif
    end
  end

`ifdef EC_FORMAL_COVER
  // ---------------------------------------------------------------------------
  // Reachability: the assumptions admit the traces the proofs are about
  // ---------------------------------------------------------------------------
  logic after_taken_q;
  logic p3_drain_bubble_q;
  logic retired_q;
  logic clear_switch_q;
  logic active_write_q;
  logic bubble_since_start_q;
  logic shadow_reads_in;

  assign shadow_reads_in = ec_spec_pkg::spec_is_input(ec_spec_pkg::spec_read_addr(shadow_data));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_taken_q        <= 1'b0;
      p3_drain_bubble_q    <= 1'b0;
      retired_q            <= 1'b0;
      clear_switch_q       <= 1'b0;
      active_write_q       <= 1'b0;
      bubble_since_start_q <= 1'b0;
    end else begin
      // A taken branch in BR, and no retirement since.
      if (br_taken) begin
        after_taken_q <= 1'b1;
      end else if (pipe_retire.valid) begin
        after_taken_q <= 1'b0;
      end
      // P3 holds a slot that a stopped fetch turned into a bubble.
      p3_drain_bubble_q <= fetch_stop_i && !br_taken;
      // A run-time switch with clear has loaded both machines after at
      // least one retirement of the program before it.
      if (pipe_retire.valid) begin
        retired_q <= 1'b1;
      end
      if (load_i && clear_i && retired_q) begin
        clear_switch_q <= 1'b1;
      end
      // A write presented to the bank both machines run, with no pending
      // switch to protect it otherwise.
      active_write_q <= prog_req_i.valid && started_q && (prog_req_i.bank == pipe_bank) &&
          !guard_pending_i;
      if (started_q && fetch_stop_i) begin
        bubble_since_start_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      c_retire_after_taken : cover (pipe_retire.valid && after_taken_q);
      c_retire_below_bubble :
      cover (pipe_retire.valid && p3_drain_bubble_q && !p3.valid && p2.valid && rt.valid);
      c_retire_after_clear : cover (pipe_retire.valid && clear_switch_q);
      c_out_write_checked : cover (shadow_out_we);
      c_in_read_retires : cover (pipe_retire.valid && shadow_reads_in);
      c_active_write_dropped : cover (prog_err && active_write_q);
      c_taken_without_bubble :
      cover (pipe_retire.valid && after_taken_q && started_q && !bubble_since_start_q);
    end
  end
`endif

endmodule
