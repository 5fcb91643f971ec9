// Proof harness of echo-check's control: the whole top level under free pins,
// with the checker's verdict and output-write stream cut free by the proof
// script, against models of the switch timeline, the fault latch, the output
// ports and the store guard written from the specification's tables.
module ec_top_formal #(
    parameter ec_pkg::ec_cfg_t CFG = '{
        safe_out: {16'h8007, 16'h0106, 16'h7005, 16'h0004, 16'hff03, 16'h0002, 16'h0f01, 16'h5a00}
    }
) (
    input logic              clk_i,
    input logic              rst_ni,
    input ec_pkg::prog_req_t prog_req_i,
    input ec_pkg::cfg_req_t  cfg_req_i,
    input ec_pkg::in_vec_t   in_i
);

  // Switch cycles of the specification's timeline: cycle 0 captures, 1-4
  // drain, 5 loads, 6 and on acknowledge.
  localparam logic [2:0] PH_IDLE = 3'd0;
  localparam logic [2:0] PH_DRAIN_FIRST = 3'd1;
  localparam logic [2:0] PH_LOAD = 3'd5;
  localparam logic [2:0] PH_ACK = 3'd6;
  localparam int unsigned HIST = 6;
  localparam ec_pkg::out_vec_t SAFE_OUT = CFG.safe_out;

  typedef logic [ec_pkg::PROG_DEPTH-1:0][ec_pkg::INSTR_W-1:0] bank_words_t;

  // One cycle's request to the output ports: SAFE_OUT, or a checked write.
  typedef struct packed {
    logic                         safe;
    logic                         we;
    logic [ec_pkg::OUT_IDX_W-1:0] idx;
    ec_pkg::data_t                data;
  } out_req_t;
  localparam out_req_t OUT_REQ_RESET = '{safe: 1'b1, we: 1'b0, idx: '0, data: '0};

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                 prog_err;
  logic                 cfg_ack;
  ec_pkg::out_vec_t     out;
  logic                 fault;
  ec_pkg::fault_cause_t fault_cause;

  echo_check #(
      .CFG(CFG)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .prog_req_i   (prog_req_i),
      .prog_err_o   (prog_err),
      .cfg_req_i    (cfg_req_i),
      .cfg_ack_o    (cfg_ack),
      .in_i         (in_i),
      .out_o        (out),
      .fault_o      (fault),
      .fault_cause_o(fault_cause)
  );

  // Internal nets the properties speak about. The proof script cuts
  // shadow_mismatch, shadow_out_we, shadow_out_idx and shadow_out_data (and,
  // where EC_FORMAL_SHADOW_BANK_FREE is set, shadow_bank): the solver drives
  // them freely in every cycle, so every checker verdict and every output
  // write, upset or not, is covered. The compare proof also cuts both
  // switch copies' state registers.
  logic                                           run;
  ec_pkg::fault_cause_t                           checker_mismatch;
  logic                                           checker_out_we;
  logic                   [ec_pkg::OUT_IDX_W-1:0] checker_out_idx;
  ec_pkg::data_t                                  checker_out_data;
  ec_pkg::switch_status_t                         status_a;
  ec_pkg::switch_status_t                         status_b;
  bank_words_t                                    bank0;
  bank_words_t                                    bank1;

  assign run              = u_dut.rst_sync_n;
  assign checker_mismatch = u_dut.shadow_mismatch;
  assign checker_out_we   = u_dut.shadow_out_we;
  assign checker_out_idx  = u_dut.shadow_out_idx;
  assign checker_out_data = u_dut.shadow_out_data;
  assign status_a         = u_dut.u_switch_a.status_q;
  assign status_b         = u_dut.u_switch_b.status_q;
  assign bank0            = u_dut.u_store.gen_bank[0].u_bank.mem_q;
  assign bank1            = u_dut.u_store.gen_bank[1].u_bank.mem_q;

  // Formal-only first-cycle marker (initial values are honoured by the
  // solver, never by the design).
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      m_start_in_reset : assume (!rst_ni);
    end
  end

  // ---------------------------------------------------------------------------
  // Switch model, from the timeline table: capture in IDLE, four drain
  // cycles, the load, then ack until valid is sampled low (one cycle if valid
  // was sampled low before the ack)
  // ---------------------------------------------------------------------------
  logic [2:0] sw_phase_q;
  logic sw_bank_q;
  ec_pkg::pc_t sw_entry_pc_q;
  logic sw_clear_q;
  logic sw_released_q;
  logic sw_started_q;
  logic sw_capture;
  logic sw_pending;
  logic sw_clear_load;
  logic [HIST:1] capture_hist_q;
  logic active_bank_q;

  assign sw_capture = (sw_phase_q == PH_IDLE) && cfg_req_i.valid;
  assign sw_pending = (sw_phase_q >= PH_DRAIN_FIRST) && (sw_phase_q <= PH_LOAD);
  assign sw_clear_load = (sw_phase_q == PH_LOAD) && sw_clear_q;

  always_ff @(posedge clk_i or negedge run) begin
    if (!run) begin
      sw_phase_q     <= PH_IDLE;
      sw_bank_q      <= 1'b0;
      sw_entry_pc_q  <= '0;
      sw_clear_q     <= 1'b0;
      sw_released_q  <= 1'b0;
      sw_started_q   <= 1'b0;
      capture_hist_q <= '0;
      active_bank_q  <= 1'b0;
    end else begin
      capture_hist_q <= {capture_hist_q[HIST-1:1], sw_capture};
      if (sw_phase_q == PH_IDLE) begin
        if (cfg_req_i.valid) begin
          sw_phase_q    <= PH_DRAIN_FIRST;
          sw_bank_q     <= cfg_req_i.bank;
          sw_entry_pc_q <= cfg_req_i.entry_pc;
          sw_clear_q    <= cfg_req_i.clear;
          sw_released_q <= 1'b0;
        end
      end else if (sw_phase_q == PH_ACK) begin
        if (!cfg_req_i.valid || sw_released_q) begin
          sw_phase_q <= PH_IDLE;
        end
      end else begin
        sw_phase_q    <= sw_phase_q + 3'd1;
        sw_released_q <= sw_released_q || !cfg_req_i.valid;
      end
      if (sw_phase_q == PH_LOAD) begin
        sw_started_q  <= 1'b1;
        active_bank_q <= sw_bank_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fault, output and guard models: a mismatch of any cause latches the fault
  // and records its bits; only a clearing load without a mismatch or a reset
  // clears it. The ports go to SAFE_OUT on a mismatch, while faulted and at a
  // clearing load, and otherwise take a checked write. A program write is
  // judged in the cycle it is presented, waits one cycle in the store's write
  // register and lands at the end of that cycle unless the second check drops
  // it there.
  // ---------------------------------------------------------------------------
  ec_pkg::fault_cause_t   mismatch;
  logic                   any_mismatch;
  logic                   fault_q;
  ec_pkg::fault_cause_t   cause_q;
  logic                   out_safe;
  ec_pkg::out_vec_t       out_q;
  ec_pkg::out_vec_t       out_written;
  out_req_t               out_req;
  out_req_t               out_req_q;
  logic                   write_judged;
  logic                   write_drop;
  logic                   write_accept;
  logic                   late_drop;
  logic                   write_lands;

  // The specification's two top-level compares. Both leave out a recovery
  // load, a cycle in which both switch copies are in LOAD while the fault is
  // latched (either fault flop set), that edge overwriting what they
  // compare: the bank selects are not compared at all then, and the copies
  // are compared without their started flags (both set them at that edge).
  // In a load cycle without a latched fault both compares count in full.
  logic                   both_load;
  logic                   recovery_load;
  logic                   banks_differ;
  logic                   copies_differ;
  ec_pkg::switch_status_t compared_a;
  ec_pkg::switch_status_t compared_b;

  assign both_load = (status_a.state == ec_pkg::SW_LOAD) && (status_b.state == ec_pkg::SW_LOAD);
  assign recovery_load = both_load && (u_dut.u_fault.fault_a_q || u_dut.u_fault.fault_b_q);
  assign banks_differ = !recovery_load && (u_dut.pipe_bank != u_dut.shadow_bank);

  always_comb begin
    compared_a = status_a;
    compared_b = status_b;
    if (recovery_load) begin
      compared_a.started = 1'b0;
      compared_b.started = 1'b0;
    end
  end
  assign copies_differ = compared_a != compared_b;

  always_comb begin
    mismatch = checker_mismatch;
    mismatch.pc_mismatch = checker_mismatch.pc_mismatch || banks_differ;
    mismatch.switch_mismatch = checker_mismatch.switch_mismatch || copies_differ;
  end
  assign any_mismatch = mismatch != '0;
  assign out_safe = fault_q || any_mismatch || sw_clear_load;

  // The ports take a request into their commit registers, and the pins
  // show it one cycle later.
  assign out_req = '{
          safe: out_safe,
          we: checker_out_we,
          idx: checker_out_idx,
          data: checker_out_data
      };

  always_comb begin
    out_written = out_q;
    out_written[out_req_q.idx] = out_req_q.data;
  end

  // Judgement, in the cycle the write is presented: dropped when its bank is
  // active in either machine once started, or is the bank of a pending
  // switch. A block in reset judges nothing: the write is ignored, without
  // prog_err_o.
  assign write_judged = run && prog_req_i.valid;
  assign write_drop = write_judged &&
      ((sw_started_q && ((prog_req_i.bank == u_dut.pipe_bank) ||
                         (prog_req_i.bank == u_dut.shadow_bank))) ||
       (sw_pending && (prog_req_i.bank == sw_bank_q)));
  assign write_accept = write_judged && !write_drop;

  // The write register: the accepted write of the cycle before and whether a
  // switch was pending when it was judged. Like the store's, it has no reset:
  // a write accepted in the cycle before a reset still lands, at the first
  // edge in reset.
  logic           wr_valid_q;
  logic           wr_bank_q;
  ec_pkg::pc_t    wr_addr_q;
  ec_pkg::instr_t wr_data_q;
  logic           wr_pending_q;
  always_ff @(posedge clk_i) begin
    wr_valid_q   <= write_accept;
    wr_bank_q    <= prog_req_i.bank;
    wr_addr_q    <= prog_req_i.addr;
    wr_data_q    <= prog_req_i.data;
    wr_pending_q <= sw_pending;
  end

  // Second check, at the write edge: dropped when its bank is now the bank
  // of either machine once started, or when the register's two bank bits
  // differ (never in this model: it holds the bank once, and the store's
  // two bits are asserted equal to it). A write judged in cycle 0 of a
  // switch to the bank being switched to was judged with no switch
  // pending, and lands in cycle 1 while the switch pends.
  assign late_drop = wr_valid_q &&
      (sw_started_q && ((wr_bank_q == u_dut.pipe_bank) || (wr_bank_q == u_dut.shadow_bank)));
  assign write_lands = wr_valid_q && !late_drop;

  always_ff @(posedge clk_i or negedge run) begin
    if (!run) begin
      fault_q <= 1'b0;
      cause_q <= '0;
      out_q <= SAFE_OUT;
      out_req_q <= OUT_REQ_RESET;
    end else begin
      if (any_mismatch) begin
        fault_q <= 1'b1;
      end else if (sw_clear_load) begin
        fault_q <= 1'b0;
      end
      if (any_mismatch && !fault_q) begin
        cause_q <= mismatch;
      end else if (sw_clear_load && !any_mismatch) begin
        cause_q <= '0;
      end
      out_req_q <= out_req;
      if (out_req_q.safe) begin
        out_q <= SAFE_OUT;
      end else if (out_req_q.we) begin
        out_q <= out_written;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registered copies of the previous cycle
  // ---------------------------------------------------------------------------
  logic                 checks_on;
  logic                 step_on;
  logic                 step2_on;
  logic                 prev_on_q;
  ec_pkg::cfg_req_t     prev_cfg_q;
  logic                 prev_ack_q;
  logic                 prev_released_q;
  logic                 prev_fault_q;
  logic                 prev_any_mismatch_q;
  logic                 prev_clear_load_q;
  out_req_t             prev_out_req_q;
  logic                 prev_step_on_q;
  logic                 prev2_any_mismatch_q;
  logic                 prev2_fault_q;
  logic                 prev2_clear_load_q;
  logic                 prev_run_q;
  logic                 prev_checks_q;
  ec_pkg::out_vec_t     prev_out_q;
  ec_pkg::out_vec_t     prev_out_written_q;
  ec_pkg::fault_cause_t prev_mismatch_q;
  ec_pkg::prog_req_t    prev_prog_q;
  logic                 prev_drop_q;
  logic                 prev2_drop_q;
  logic                 prev2_run_q;
  logic                 prev_late_drop_q;
  logic                 prev_wr_valid_q;
  logic                 prev_lands_q;
  logic                 prev_wr_bank_q;
  ec_pkg::pc_t          prev_wr_addr_q;
  ec_pkg::instr_t       prev_wr_data_q;
  logic                 prev_sw_pending_q;
  logic                 prev_sw_bank_q;
  logic                 prev_active0_q;
  logic                 prev_active1_q;
  bank_words_t          prev_bank0_q;
  bank_words_t          prev_bank1_q;
  logic                 prev_load_banks_differ_q;
  logic                 prev_new_load_banks_differ_q;

  always_ff @(posedge clk_i) begin
    prev_load_banks_differ_q <= recovery_load && (u_dut.pipe_bank != u_dut.shadow_bank);
    prev_new_load_banks_differ_q <= both_load && !recovery_load &&
        (u_dut.pipe_bank != u_dut.shadow_bank);
    prev_on_q <= run && !init_q;
    prev_cfg_q <= cfg_req_i;
    prev_ack_q <= cfg_ack;
    prev_released_q <= sw_released_q;
    prev_fault_q <= fault;
    prev_any_mismatch_q <= any_mismatch;
    prev_clear_load_q <= sw_clear_load;
    prev_out_req_q <= out_req_q;
    prev_step_on_q <= step_on;
    prev2_any_mismatch_q <= prev_any_mismatch_q;
    prev2_fault_q <= prev_fault_q;
    prev2_clear_load_q <= prev_clear_load_q;
    prev_run_q <= run;
    prev_checks_q <= checks_on;
    prev_out_q <= out;
    prev_out_written_q <= out_written;
    prev_mismatch_q <= mismatch;
    prev_prog_q <= prog_req_i;
    prev_drop_q <= write_drop;
    prev2_drop_q <= prev_drop_q;
    prev2_run_q <= prev_run_q;
    prev_late_drop_q <= late_drop;
    prev_wr_valid_q <= wr_valid_q;
    prev_lands_q <= write_lands;
    prev_wr_bank_q <= wr_bank_q;
    prev_wr_addr_q <= wr_addr_q;
    prev_wr_data_q <= wr_data_q;
    prev_sw_pending_q <= sw_pending;
    prev_sw_bank_q <= sw_bank_q;
    prev_active0_q <= sw_started_q && (u_dut.pipe_bank == 1'b0 || u_dut.shadow_bank == 1'b0);
    prev_active1_q <= sw_started_q && (u_dut.pipe_bank == 1'b1 || u_dut.shadow_bank == 1'b1);
    prev_bank0_q <= bank0;
    prev_bank1_q <= bank1;
  end

  // The cycle and the one before are in operation: properties over a step
  // (two steps for the pins).
  assign checks_on = !init_q;
  assign step_on   = checks_on && run && prev_on_q;
  assign step2_on  = step_on && prev_step_on_q;

  // Bitwise two-of-three majority of the output copies, written here.
  ec_pkg::out_vec_t copy0;
  ec_pkg::out_vec_t copy1;
  ec_pkg::out_vec_t copy2;
  ec_pkg::out_vec_t majority;
  assign copy0    = u_dut.u_out.copy_q[0];
  assign copy1    = u_dut.u_out.copy_q[1];
  assign copy2    = u_dut.u_out.copy_q[2];
  assign majority = (copy0 & copy1) | (copy0 & copy2) | (copy1 & copy2);

  // A bank's words after the previous cycle's write edge: the write that
  // waited in the register then lands, if it was aimed at that bank and the
  // second check kept it.
  function automatic bank_words_t bank_after(input bank_words_t words_before, input logic bank);
    bank_words_t words_after;
    words_after = words_before;
    if (prev_lands_q && prev_wr_bank_q == bank) begin
      words_after[prev_wr_addr_q] = prev_wr_data_q;
    end
    return words_after;
  endfunction

  // The word the previous cycle's registered write was aimed at, as the
  // bank holds it now.
  ec_pkg::instr_t prev_wr_word;
  assign prev_wr_word = prev_wr_bank_q ? bank1[prev_wr_addr_q] : bank0[prev_wr_addr_q];

  // ---------------------------------------------------------------------------
  // Properties: single expressions over current state and registered copies
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checks_on) begin
`ifdef EC_FORMAL_SWITCH
      // Both copies hold one state without an upset; the top level's
      // compare stays silent.
      a_sw_copies_equal : assert (status_a == status_b);
      // Each copy against the timeline model.
      a_sw_a_ack : assert (u_dut.sw_a_ack == (sw_phase_q == PH_ACK));
      a_sw_b_ack : assert (u_dut.sw_b_ack == (sw_phase_q == PH_ACK));
      a_sw_a_load : assert (u_dut.sw_a_load == (sw_phase_q == PH_LOAD));
      a_sw_b_load : assert (u_dut.sw_b_load == (sw_phase_q == PH_LOAD));
      a_sw_a_pending : assert (u_dut.sw_a_pending == sw_pending);
      a_sw_b_pending : assert (u_dut.sw_b_pending == sw_pending);
      a_sw_a_started : assert (u_dut.sw_a_started == sw_started_q);
      a_sw_b_started : assert (u_dut.sw_b_started == sw_started_q);
      a_sw_a_fetch_stop : assert (u_dut.sw_a_fetch_stop == (!sw_started_q || sw_pending));
      a_sw_b_fetch_stop : assert (u_dut.sw_b_fetch_stop == (!sw_started_q || sw_pending));
      // Fields ignored while pending: the load and the guard see the fields
      // captured in cycle 0.
      a_sw_a_fields :
      assert (!sw_pending ||
              (u_dut.sw_a_load_pc == sw_entry_pc_q && u_dut.sw_a_load_bank == sw_bank_q &&
               u_dut.sw_a_pending_bank == sw_bank_q));
      a_sw_b_fields :
      assert (!sw_pending ||
              (u_dut.sw_b_load_pc == sw_entry_pc_q && u_dut.sw_b_load_bank == sw_bank_q &&
               u_dut.sw_b_pending_bank == sw_bank_q));
      a_sw_a_clear : assert (u_dut.sw_a_clear == sw_clear_load);
      a_sw_b_clear : assert (u_dut.sw_b_clear == sw_clear_load);
      // The pins: ack is the model's, and the load happens in cycle 5 and
      // the ack rises in cycle 6 after a capture in cycle 0.
      a_ack_pin : assert (cfg_ack == (sw_phase_q == PH_ACK));
      a_load_cycle5 : assert (u_dut.sw_a_load == capture_hist_q[5]);
      a_ack_rise_cycle6 : assert (!step_on || ((cfg_ack && !prev_ack_q) == capture_hist_q[6]));
      // Ack holds while valid stays high, falls once valid is sampled low,
      // and lasts one cycle when valid fell before it.
      a_ack_held :
      assert (!step_on || !(prev_ack_q && prev_cfg_q.valid && !prev_released_q) || cfg_ack);
      a_ack_released : assert (!step_on || !(prev_ack_q && !prev_cfg_q.valid) || !cfg_ack);
      a_ack_one_cycle : assert (!step_on || !(prev_ack_q && prev_released_q) || !cfg_ack);
      // Both machines take the bank at the load (the checker's bank only
      // where the proof script leaves it in place).
`ifdef EC_FORMAL_SHADOW_BANK_FREE
      a_bank_loaded : assert (u_dut.pipe_bank == active_bank_q);
`else
      a_bank_loaded :
      assert (u_dut.pipe_bank == active_bank_q && u_dut.shadow_bank == active_bank_q);
`endif
      // Lemma for the induction: the design's drain count and release flag
      // follow the model's cycle.
      a_sw_drain_count :
      assert (!sw_pending || sw_phase_q == PH_LOAD ||
              status_a.drain_count == ec_pkg::drain_count_t'(sw_phase_q - PH_DRAIN_FIRST));
      a_sw_released : assert (sw_phase_q == PH_IDLE || status_a.released == sw_released_q);
      // Lemma: the model's cycle is in range, and the design's state is the
      // one the model's cycle names.
      a_sw_phase_range : assert (sw_phase_q <= PH_ACK);
      a_sw_state :
      assert (status_a.state == (sw_phase_q == PH_IDLE ? ec_pkg::SW_IDLE :
                                 sw_phase_q == PH_LOAD ? ec_pkg::SW_LOAD :
                                 sw_phase_q == PH_ACK ? ec_pkg::SW_ACK : ec_pkg::SW_DRAIN));
      // Lemma: the captured fields are the model's from capture to the ack.
      a_sw_captured :
      assert (sw_phase_q == PH_IDLE ||
              (status_a.bank == sw_bank_q && status_a.entry_pc == sw_entry_pc_q &&
               status_a.clear == sw_clear_q));
      // Lemma: the capture history is the model's cycle count.
      a_capture_hist :
      assert (capture_hist_q[5:1] == {sw_phase_q == 3'd5, sw_phase_q == 3'd4, sw_phase_q == 3'd3,
                                      sw_phase_q == 3'd2, sw_phase_q == 3'd1} &&
              (!capture_hist_q[6] || sw_phase_q == PH_ACK));
`endif

`ifdef EC_FORMAL_FAULT
      // The fault and its cause against the model: set by any mismatch,
      // held until a clearing load without a mismatch or a reset, cause of
      // the first mismatching cycle.
      a_fault_model : assert (fault == fault_q);
      a_cause_model : assert (fault_cause == cause_q);
      a_fault_sets : assert (!step_on || !prev_any_mismatch_q || fault);
      a_fault_holds :
      assert (!step_on || !prev_fault_q || (prev_clear_load_q && !prev_any_mismatch_q) || fault);
      a_fault_clears :
      assert (!step_on || !(prev_clear_load_q && !prev_any_mismatch_q) || (!fault && fault_cause == '0));
      a_fault_rises_on_mismatch :
      assert (!step_on || prev_fault_q || prev_any_mismatch_q || !fault);
      a_cause_first :
      assert (!step_on || !(prev_any_mismatch_q && !prev_fault_q) || fault_cause == prev_mismatch_q);
      a_fault_in_reset : assert (run || (!fault && fault_cause == '0));
      // Fetch stays stopped while the fault is latched.
      a_fetch_stop_on_fault : assert (!fault || u_dut.pipe_fetch_stop);
      // A difference of the two machines' bank selects is a PC mismatch in
      // its own cycle, except in a recovery load.
      a_bank_compare : assert (!banks_differ || u_dut.fault_mismatch.pc_mismatch);
      // Lemma for the induction: the two fault flops agree without an upset.
      a_fault_flops_equal : assert (u_dut.u_fault.fault_a_q == u_dut.u_fault.fault_b_q);
`endif

`ifdef EC_FORMAL_OUT
      // The pins against the model: they change only on a checked write or
      // to SAFE_OUT, one cycle after the commit registers took the request.
      a_out_model : assert (out == out_q);
      a_out_next :
      assert (!step_on ||
              out == (prev_out_req_q.safe ? SAFE_OUT :
                      prev_out_req_q.we ? prev_out_written_q : prev_out_q));
      // SAFE_OUT in the second cycle after a mismatch, a latched fault or a
      // clearing load; in reset at once (asynchronous) and in the two cycles
      // after the release.
      a_out_safe_after_mismatch : assert (!step2_on || !prev2_any_mismatch_q || out == SAFE_OUT);
      a_out_safe_while_fault : assert (!step2_on || !prev2_fault_q || out == SAFE_OUT);
      a_out_safe_after_clear : assert (!step2_on || !prev2_clear_load_q || out == SAFE_OUT);
      a_out_safe_in_reset : assert (rst_ni || out == SAFE_OUT);
      a_out_safe_after_reset : assert (!checks_on || !run || prev_step_on_q || out == SAFE_OUT);
      // The vote: the pins are the bitwise majority of the three copies,
      // which hold one value without an upset.
      a_out_vote : assert (out == majority);
      a_out_copies_equal : assert (copy0 == copy1 && copy1 == copy2);
      // Lemma for the induction: the registered request is safe exactly
      // after a cycle with a latched fault, a mismatch or a clearing load.
      a_out_req_safe :
      assert (!step_on ||
              out_req_q.safe == (prev_fault_q || prev_any_mismatch_q || prev_clear_load_q));
      a_out_req_after_reset : assert (!checks_on || !run || prev_on_q || out_req_q.safe);
      // Lemma for the induction: each copy's commit register holds the
      // model's request.
      a_out_commit0 : assert (u_dut.u_out.commit_q[0] == out_req_q);
      a_out_commit1 : assert (u_dut.u_out.commit_q[1] == out_req_q);
      a_out_commit2 : assert (u_dut.u_out.commit_q[2] == out_req_q);
`endif

`ifdef EC_FORMAL_GUARD
      // Contents: a bank changes only at the end of the cycle after an
      // accepted write to it, at its address, unless the second check drops
      // it there. No step is exempt, reset included: the first edge in reset
      // still lands the write accepted in the cycle before.
      a_guard_bank0 : assert (!prev_checks_q || bank0 == bank_after(prev_bank0_q, 1'b0));
      a_guard_bank1 : assert (!prev_checks_q || bank1 == bank_after(prev_bank1_q, 1'b1));
      // A bank either machine runs never changes.
      a_guard_active0 : assert (!prev_active0_q || bank0 == prev_bank0_q);
      a_guard_active1 : assert (!prev_active1_q || bank1 == prev_bank1_q);
      // A write judged while its bank is active or pending never lands: no
      // bank changes at the end of the next cycle.
      a_guard_drop_never_lands :
      assert (!prev_checks_q || !prev2_drop_q || (bank0 == prev_bank0_q && bank1 == prev_bank1_q));
      // An accepted write lands at the end of the next cycle (with the
      // checker's bank cut free, unless the second check dropped it).
`ifdef EC_FORMAL_SHADOW_BANK_FREE
      a_guard_accept_lands :
      assert (!prev_checks_q || !prev_wr_valid_q || prev_late_drop_q || prev_wr_word == prev_wr_data_q);
`else
      a_guard_accept_lands :
      assert (!prev_checks_q || !prev_wr_valid_q || prev_wr_word == prev_wr_data_q);
`endif
      // The write enable never points at an active bank, nor at the bank of
      // a switch that was already pending when the write was judged.
      a_guard_we_active :
      assert (!run || !sw_started_q ||
              (!u_dut.u_store.bank_we[u_dut.pipe_bank] && !u_dut.u_store.bank_we[u_dut.shadow_bank]));
      a_guard_we_pending :
      assert (!run || !sw_pending || !wr_pending_q || !u_dut.u_store.bank_we[sw_bank_q]);
      // prog_err_o pulses in the cycle after each dropped write (at judgement
      // or at the second check), and only then.
      a_prog_err_exact :
      assert (prog_err == (run && prev_on_q && (prev_drop_q || prev_late_drop_q)));
      // A block in reset accepts nothing: a write presented in a reset cycle
      // never lands, and prog_err_o stays low.
      a_guard_reset :
      assert ((!prev_checks_q || prev2_run_q || (bank0 == prev_bank0_q && bank1 == prev_bank1_q)) &&
              (run || !prog_err));
      // Lemmas for the induction: the store's write register holds the
      // model's (the write accepted in the cycle before, its bank in both
      // bits), which is empty after a dropped write and after a cycle in
      // reset.
      a_guard_write_reg :
      assert (u_dut.u_store.write_valid_q == wr_valid_q &&
              (!wr_valid_q ||
               (u_dut.u_store.write_bank_q == wr_bank_q &&
                u_dut.u_store.write_bank_copy_q == wr_bank_q &&
                u_dut.u_store.write_addr_q == wr_addr_q && u_dut.u_store.write_data_q == wr_data_q)));
      a_guard_drop_empty : assert (!prev_drop_q || !wr_valid_q);
      a_guard_reset_empty : assert (prev_run_q || !wr_valid_q);
`ifndef EC_FORMAL_SHADOW_BANK_FREE
      // Without an upset the second check never drops a write: the two bank
      // bits are loaded together, the machines' banks change only at a load,
      // and a write judged in the load cycle was accepted only for the bank
      // not being loaded. In the model's terms and in the store's (a valid
      // write register implies no late drop).
      a_guard_no_late_drop : assert (!late_drop);
      a_guard_store_no_late_drop :
      assert (!u_dut.u_store.write_valid_q || !u_dut.u_store.late_drop);
`endif
`endif
    end
  end

`ifdef EC_FORMAL_COMPARE
  // ---------------------------------------------------------------------------
  // The top-level compares themselves, with both switch copies' state cut
  // free (any pair of states, as upsets could leave them) and the checker's
  // bank free: the cause bits and fault_o in the same cycle are the
  // specification's compares of the two copies and of the two banks
  // ---------------------------------------------------------------------------
  always_comb begin
    if (checks_on) begin
      a_cmp_pc_cause :
      assert (u_dut.fault_mismatch.pc_mismatch == (checker_mismatch.pc_mismatch || banks_differ));
      a_cmp_switch_cause :
      assert (u_dut.fault_mismatch.switch_mismatch ==
              (checker_mismatch.switch_mismatch || copies_differ));
      a_cmp_data_causes :
      assert (u_dut.fault_mismatch.wd_mismatch == checker_mismatch.wd_mismatch &&
              u_dut.fault_mismatch.wa_mismatch == checker_mismatch.wa_mismatch);
      a_cmp_fault_pin : assert (fault == (u_dut.fault_latched || copies_differ));
    end
  end
`endif

`ifdef EC_FORMAL_TOP_COVER
  // ---------------------------------------------------------------------------
  // Reachability: the cases the properties above would otherwise pass
  // without
  // ---------------------------------------------------------------------------
  logic fields_changed_q;
  logic faulted_load_q;
  always_ff @(posedge clk_i or negedge run) begin
    if (!run) begin
      fields_changed_q <= 1'b0;
      faulted_load_q   <= 1'b0;
    end else begin
      if (sw_capture) begin
        fields_changed_q <= 1'b0;
      end else if (sw_pending && (cfg_req_i.bank != sw_bank_q) &&
                   (cfg_req_i.entry_pc != sw_entry_pc_q) && (cfg_req_i.clear != sw_clear_q)) begin
        fields_changed_q <= 1'b1;
      end
      faulted_load_q <= fault && (sw_phase_q == PH_LOAD) && !sw_clear_q;
    end
  end

  always_comb begin
    if (checks_on) begin
      c_ack_held : cover (step_on && prev_ack_q && cfg_ack);
      c_ack_one_cycle :
      cover (step_on && prev_ack_q && prev_released_q && prev_cfg_q.valid && !cfg_ack);
      c_load_fields_changed : cover (u_dut.sw_a_load && fields_changed_q);
      c_first_start : cover (step_on && sw_started_q && cfg_ack && !prev_ack_q);
      c_mismatch_to_safe :
      cover (step2_on && prev2_any_mismatch_q && !prev2_fault_q && prev_out_q != SAFE_OUT);
      c_cause_held :
      cover (step_on && prev_fault_q && prev_any_mismatch_q && fault_cause != prev_mismatch_q);
      c_switch_cause : cover (step_on && fault && fault_cause.switch_mismatch && !prev_fault_q);
`ifdef EC_FORMAL_SHADOW_BANK_FREE
      c_bank_mismatch :
      cover (step_on && fault && !prev_fault_q && u_dut.pipe_bank != u_dut.shadow_bank);
      // One clearing switch ends a fault although the banks still differed
      // in its load cycle (a recovery load).
      c_clear_banks_differ :
      cover (step_on && prev_fault_q && prev_clear_load_q && prev_load_banks_differ_q && !fault);
      // A bank difference in a load cycle without a latched fault is a new
      // upset: it sets the fault.
      c_load_banks_differ_flagged :
      cover (step_on && !prev_fault_q && prev_new_load_banks_differ_q && fault);
`endif
      c_fault_cleared : cover (step_on && prev_fault_q && !fault);
      c_fault_kept_by_plain_switch : cover (step_on && faulted_load_q && fault && cfg_ack);
      c_out_write_lands :
      cover (step_on && !prev_out_req_q.safe && prev_out_req_q.we && out != prev_out_q);
      c_drop_active :
      cover (step_on && prog_err && prev_drop_q && prev_prog_q.bank == u_dut.pipe_bank && !sw_pending);
      c_drop_pending :
      cover (step_on && prog_err && prev_drop_q && prev_prog_q.bank != u_dut.pipe_bank);
      c_accept_after_start :
      cover (step_on && sw_started_q && prev_lands_q && (prev_bank0_q != bank0 || prev_bank1_q != bank1));
      // A write judged in cycle 0 of a switch to the bank being switched to
      // lands in cycle 1, while that switch is pending.
      c_cycle0_write_lands :
      cover (step_on && prev_lands_q && prev_sw_pending_q && prev_wr_bank_q == prev_sw_bank_q &&
             (prev_bank0_q != bank0 || prev_bank1_q != bank1));
      // A write accepted in the cycle before a reset lands at the first edge
      // in reset.
      c_lands_in_reset :
      cover (prev_checks_q && prev_lands_q && !prev_run_q && (prev_bank0_q != bank0 || prev_bank1_q != bank1));
`ifdef EC_FORMAL_SHADOW_BANK_FREE
      // The second check drops a write whose bank the checker took between
      // judgement and write, as an upset of its bank select would: prog_err_o
      // pulses and no bank changes.
      c_late_drop :
      cover (step_on && prev_late_drop_q && !prev_drop_q && prog_err &&
             prev_bank0_q == bank0 && prev_bank1_q == bank1);
`endif
    end
  end
`endif

endmodule
