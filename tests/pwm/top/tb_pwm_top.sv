// Top-level bench of pwm: constrained-random register programs run against
// the block model, every output compared in every cycle; shadow updates,
// sync pulses, trips of both kinds and software forces at random cycles,
// resets in operation, bad bus accesses; then the directed corners of the
// specification, among them the asynchronous trip with the clock stopped.
module tb_pwm_top;

  // The default CFG, or with PWM_TB_WIDE_CFG the widest CFG the block proof
  // covers (every channel and trip input, minimum dead time 2,
  // cycle-by-cycle trips out of reset), taken from the proof's own package.
`ifdef PWM_TB_WIDE_CFG
  localparam pwm_pkg::pwm_cfg_t CFG = pwm_top_formal_pkg::CFG_WIDE;
  localparam string BENCH = "pwm_top_wide";
`else
  localparam pwm_pkg::pwm_cfg_t CFG = pwm_pkg::PWM_CFG_DEFAULT;
  localparam string BENCH = "pwm_top";
`endif
  localparam int unsigned NUM_CH = CFG.num_ch;
  localparam int unsigned NUM_TRIP = CFG.num_trip;
  localparam int unsigned MIN_DEAD = CFG.min_dead;
  localparam int unsigned HALF_PERIOD = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned REQUIRED_TRIP_CLOCKS = 3;
  // A trip in the dead time is raised within its first half (and in its
  // first clock when the dead time is short).
  localparam int unsigned DEAD_TIME_TRIP_BEFORE = (MIN_DEAD / 2 > 2) ? MIN_DEAD / 2 : 2;

  // Register offsets, from the specification's register map.
  localparam logic [11:0] A_ID = 12'h000, A_CTRL = 12'h004, A_PERIOD = 12'h008;
  localparam logic [11:0] A_PHASE = 12'h00C, A_COUNT = 12'h010, A_PERIOD_ACT = 12'h014;
  localparam logic [11:0] A_CMD = 12'h018, A_STATUS = 12'h01C, A_IRQ_EN = 12'h020;
  localparam logic [11:0] A_TZ_SEL = 12'h024, A_TZ_FILT = 12'h028, A_TZ_STATE = 12'h02C;
  localparam logic [11:0] A_SOCA = 12'h030, A_SOCB = 12'h034;
  localparam logic [11:0] C_CMPA = 12'h000, C_CMPB = 12'h004, C_CTRL = 12'h008;
  localparam logic [11:0] C_AQ_A = 12'h00C, C_AQ_B = 12'h010, C_DB = 12'h014;
  localparam logic [11:0] C_CMP_ACT = 12'h018, C_OUT_STATE = 12'h01C;
  localparam logic [31:0] CTRL_EN = 32'h1, CTRL_UPDOWN = 32'h2, CTRL_LOCK = 32'h4;
  localparam logic [31:0] CTRL_PRD_IMM = 32'h8, CTRL_PHSEN = 32'h10, CTRL_OE = 32'h40;
  localparam logic [31:0] CMD_SWSYNC = 32'h1, CMD_FRC_OST = 32'h2, CMD_FRC_CBC = 32'h4;
  localparam logic [31:0] ST_OST = 32'h4;

  // -------------------------------------------------------------------------
  // Clock (it can be stopped), reset, pins, DUT, checker
  // -------------------------------------------------------------------------
  logic clk = 1'b0;
  bit clk_enable = 1'b1;
  logic rst_n;
  logic [NUM_TRIP-1:0] trip_pins;
  logic sync_pin;
  logic sync_out;
  logic [NUM_CH-1:0] pwm_hi;
  logic [NUM_CH-1:0] pwm_lo;
  logic [1:0] soc;
  logic irq;
  longint unsigned rising_edges = 0;

  initial begin
    forever begin
      #(HALF_PERIOD);
      if (clk_enable) clk = !clk;
    end
  end
  always @(posedge clk) rising_edges <= rising_edges + 1;

  cmn_bus_if u_bus (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  pwm #(
      .CFG(CFG)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .reg_req_i(u_bus.req),
      .reg_rsp_o(u_bus.rsp),
      .trip_i   (trip_pins),
      .sync_i   (sync_pin),
      .sync_o   (sync_out),
      .pwm_hi_o (pwm_hi),
      .pwm_lo_o (pwm_lo),
      .soc_o    (soc),
      .irq_o    (irq)
  );

  // High and low side never on together, and the minimum dead time, on
  // every cycle of the run.
  pwm_shoot_through_check #(
      .NUM_CH  (NUM_CH),
      .MIN_DEAD(MIN_DEAD)
  ) u_check (
      .clk_i (clk),
      .rst_ni(rst_n),
      .hi_i  (pwm_hi),
      .lo_i  (pwm_lo)
  );

  cmn_tb_pkg::cmn_tb_report report = new("tb_pwm_top");
  cmn_tb_pkg::cmn_bus_driver bus;
  pwm_model_pkg::block_model model = new(
      NUM_CH, NUM_TRIP, MIN_DEAD, CFG.trip_ost_en, CFG.trip_cbc_en, CFG.trip_async_en
  );

  // -------------------------------------------------------------------------
  // Monitor: in the middle of every cycle, the outputs against the model,
  // then the model takes the edge that ends the cycle. Asynchronous inputs
  // change only in the first half of a cycle, so the model sees what the
  // block samples at the edge.
  // -------------------------------------------------------------------------
  longint unsigned compared_cycles = 0;
  longint unsigned mismatch_cycles = 0;
  longint unsigned cycle = 0;

  // Coverage of the run (each must be reached, see the end of the run).
  int unsigned cov_zero, cov_period, cov_suppress, cov_trip_cycles, cov_cbc_release;
  int unsigned cov_boundary_writes, cov_trip_in_dead_time, cov_irq, cov_soc, cov_sync_out;
  int unsigned cov_hi_on, cov_lo_on, cov_resets, cov_bad_accesses, cov_async_blank;
  int unsigned cov_lock_boundary, cov_partial_strobes, cov_write_then_read;

  // Trip latency on the synchronized path: measured from the cycle whose
  // ending edge first samples the pin high to the first cycle with every
  // tripped pin off.
  int worst_trip_clocks = -1;
  int unsigned trip_measurements = 0;
  int trip_measure_start = -1;
  int trip_measure_filter = 0;
  logic [NUM_CH-1:0] trip_measure_pairs = '0;
  logic [NUM_TRIP-1:0] trip_pins_before = '0;

  // Dead time at the pins: the shortest both-off gap seen between one side
  // turning off and the other side turning on. last_off is the side that
  // turned off last (0 high, 1 low, -1 none since the other came on).
  int unsigned gap_count[NUM_CH];
  int last_off[NUM_CH];
  logic [NUM_CH-1:0] hi_prev = '0, lo_prev = '0;
  int unsigned shortest_gap = 32'hFFFF_FFFF;
  int unsigned gaps_measured = 0;

  function automatic bit in_dead_time(int ch);
    return last_off[ch] >= 0 && !pwm_hi[ch] && !pwm_lo[ch];
  endfunction

  bit measure_enabled = 1'b1;

  always @(negedge rst_n) model.reset();

  // The pairs whose trip actions turn both sides off: the latency is
  // measured on their pins (a side held or forced on by its action stays on).
  function automatic logic [NUM_CH-1:0] trip_off_pairs();
    logic [NUM_CH-1:0] pairs;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pairs[ch] = !(model.ch_ctrl[ch][9:8] inside {2'd1, 2'd2})
          && !(model.ch_ctrl[ch][11:10] inside {2'd1, 2'd2});
    end
    return pairs;
  endfunction

  task automatic compare_outputs();
    bit bad;
    logic [NUM_CH-1:0] want_hi, want_lo;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      want_hi[ch] = model.pin_hi(ch, 8'(trip_pins));
      want_lo[ch] = model.pin_lo(ch, 8'(trip_pins));
    end
    bad = pwm_hi !== want_hi || pwm_lo !== want_lo || sync_out !== model.tb.sync_o
        || soc !== {model.soc[1], model.soc[0]} || irq !== model.irq
        || u_bus.rsp.valid !== model.rsp_valid;
    if (model.rsp_valid && u_bus.rsp.valid === 1'b1) begin
      bad |= u_bus.rsp.error !== model.rsp_error || u_bus.rsp.rdata !== model.rsp_rdata;
    end
    report.checks += 7;
    compared_cycles++;
    if (bad) begin
      mismatch_cycles++;
      report.error($sformatf(
                   "cycle %0d: hi %b lo %b sync_o %b soc %b irq %b rsp %b/%b/%h; model hi %b lo %b sync_o %b soc %b%b irq %b rsp %b/%b/%h",
                   cycle,
                   pwm_hi,
                   pwm_lo,
                   sync_out,
                   soc,
                   irq,
                   u_bus.rsp.valid,
                   u_bus.rsp.error,
                   u_bus.rsp.rdata,
                   want_hi,
                   want_lo,
                   model.tb.sync_o,
                   model.soc[1],
                   model.soc[0],
                   model.irq,
                   model.rsp_valid,
                   model.rsp_error,
                   model.rsp_rdata
                   ));
    end
  endtask

  // Figures and coverage of the cycle, from the block's own pins.
  task automatic measure_cycle();
    logic [NUM_CH-1:0] pins_on;
    pins_on = (pwm_hi | pwm_lo) & trip_measure_pairs;
    if (|pwm_hi) cov_hi_on++;
    if (|pwm_lo) cov_lo_on++;
    if (irq === 1'b1) cov_irq++;
    if (|soc) cov_soc++;
    if (sync_out === 1'b1) cov_sync_out++;
    if ((model.ilk[0].hi || model.ilk[0].lo) && !(pwm_hi[0] || pwm_lo[0])) cov_async_blank++;
    // Trip latency, synchronized path.
    if (trip_measure_start >= 0) begin
      if (pins_on == '0) begin
        int clocks;
        clocks = int'(cycle) - trip_measure_start - trip_measure_filter;
        if (clocks > worst_trip_clocks) worst_trip_clocks = clocks;
        trip_measurements++;
        trip_measure_start = -1;
      end else if (int'(cycle) - trip_measure_start > 40 + trip_measure_filter) begin
        report.error($sformatf(
                     "cycle %0d: pins still on %0d cycles after a trip",
                     cycle,
                     int'(cycle) - trip_measure_start
                     ));
        trip_measure_start = -1;
      end
    end
    // Both-off gaps at the pins.
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (hi_prev[ch] && !pwm_hi[ch]) begin
        last_off[ch]  = 0;
        gap_count[ch] = 0;
      end
      if (lo_prev[ch] && !pwm_lo[ch]) begin
        last_off[ch]  = 1;
        gap_count[ch] = 0;
      end
      if (!pwm_hi[ch] && !pwm_lo[ch] && last_off[ch] >= 0) gap_count[ch]++;
      if ((!hi_prev[ch] && pwm_hi[ch] && last_off[ch] == 1)
          || (!lo_prev[ch] && pwm_lo[ch] && last_off[ch] == 0)) begin
        if (gap_count[ch] < shortest_gap) shortest_gap = gap_count[ch];
        gaps_measured++;
      end
      if (pwm_hi[ch] || pwm_lo[ch]) begin
        if (!(hi_prev[ch] && !pwm_hi[ch]) && !(lo_prev[ch] && !pwm_lo[ch])) last_off[ch] = -1;
      end
    end
    hi_prev = pwm_hi;
    lo_prev = pwm_lo;
  endtask

  always @(negedge clk) begin
    logic [NUM_TRIP-1:0] newly_high;
    compare_outputs();
    if (rst_n === 1'b1 && model.running()) begin
      measure_cycle();
    end else begin
      foreach (last_off[ch]) last_off[ch] = -1;
      hi_prev = '0;
      lo_prev = '0;
      trip_measure_start = -1;
    end
    // A latency measurement ends without a figure when the pin falls before
    // the pins are off, or a bus write changes the setting meanwhile.
    if (trip_measure_start >= 0 && (trip_pins != trip_pins_before
        || (u_bus.req.valid && u_bus.req.write))) begin
      trip_measure_start = -1;
    end
    // Start a latency measurement when a synchronized-only trip pin rises
    // with no trip active and a pin on in a pair whose trip actions are off.
    newly_high = trip_pins & ~trip_pins_before;
    if (measure_enabled && trip_measure_start < 0 && newly_high != '0 && model.running()
        && !model.last_trip && !model.ost && !model.cbc && (|((pwm_hi | pwm_lo) & trip_off_pairs()))
        && ((8'(trip_pins) & model.tz_sel[23:16]) == '0)
        && ((8'(newly_high) & (model.tz_sel[7:0] | model.tz_sel[15:8])) == 8'(newly_high))
        && model.ctrl[6] && !model.last_hit_any) begin
      trip_measure_start  = int'(cycle);
      trip_measure_pairs  = trip_off_pairs();
      trip_measure_filter = int'(model.tz_filt[7:0]);
    end
    trip_pins_before = trip_pins;
    cover_before_edge();
    model.edge_step(u_bus.req, 8'(trip_pins), sync_pin, rst_n);
    cover_after_edge();
    if (model.running()) begin
      if (model.last_zero) cov_zero++;
      if (model.last_period) cov_period++;
      if (model.last_trip) cov_trip_cycles++;
      if (model.last_cbc_release) cov_cbc_release++;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (model.last_suppress[ch]) cov_suppress++;
        if (model.last_trip && in_dead_time(ch)) cov_trip_in_dead_time++;
      end
      if (u_bus.req.valid && u_bus.req.write && (model.last_zero || model.last_period)
          && (u_bus.req.addr == A_PERIOD || (u_bus.req.addr >= 12'h100
              && u_bus.req.addr[4:0] inside {C_CMPA[4:0], C_CMPB[4:0]}))) begin
        cov_boundary_writes++;
      end
    end
    cycle++;
  end


  // -------------------------------------------------------------------------
  // Cover points of the test plan, as covergroups counted in the coverage
  // data file of a --coverage-user build (make coverage). They sample the
  // model's view of each cycle (the model equals the pins in every cycle),
  // from its registers before the edge and its coverage view after it.
  // -------------------------------------------------------------------------
  localparam int EVT_ZERO = 0, EVT_PERIOD = 1, EVT_CAU = 2, EVT_CAD = 3, EVT_CBU = 4, EVT_CBD = 5;
  localparam int LOAD_AT_ZERO = 0, LOAD_AT_PERIOD = 1, LOAD_BOTH_AT_ZERO = 2;
  localparam int LOAD_BOTH_AT_PERIOD = 3, LOAD_IMMEDIATE = 4, LOAD_HELD_BY_LOCK = 5;
  localparam int DB_COMP_SRC_A = 0, DB_COMP_SRC_B = 1, DB_INV_SRC_A = 2, DB_INV_SRC_B = 3;
  localparam int DB_DUAL = 4;
  localparam int KIND_OST = 0, KIND_CBC = 1, KIND_ASYNC = 2, KIND_STATUS_ONLY = 3;
  localparam int SOFT_FRC_OST = 0, SOFT_FRC_CBC = 1, SOFT_OST_CLEARED = 2, SOFT_CBC_RELEASED = 3;
  localparam int PHASE_UP_MODE = 0, PHASE_UPDOWN_AT_ZERO = 1, PHASE_UPDOWN_AT_PERIOD = 2;
  localparam int PHASE_UPDOWN_DIR_UP = 3, PHASE_UPDOWN_DIR_DOWN = 4;
  localparam int SOC_FIRST = 0, SOC_NTH = 1, SOC_SKIPPED = 2;

  int cv_mode, cv_tb_evt, cv_prescaled;
  int cv_load, cv_cmp;
  int cv_aq_evt, cv_aq_act, cv_aq_out;
  int cv_db_mode, cv_side;
  int cv_trip_pin, cv_trip_kind, cv_trip_soft, cv_trip_act;
  int cv_sync_src, cv_sync_loads, cv_phase_dir, cv_synco;
  int cv_soc_idx, cv_soc_dir, cv_soc_count;

  // Counter modes at their zero and period events, with and without prescale.
  covergroup cg_timebase;
    cp_mode: coverpoint cv_mode {bins up = {0}; bins updown = {1};}
    cp_event: coverpoint cv_tb_evt {bins zero = {EVT_ZERO}; bins period = {EVT_PERIOD};}
    cp_prescaled: coverpoint cv_prescaled {bins divide_by_1 = {0}; bins divide_by_more = {1};}
    x_mode_event: cross cp_mode, cp_event;
  endgroup

  // Every load mode of both compares moving a new value, and the global lock
  // holding one at its boundary.
  covergroup cg_load;
    cp_load: coverpoint cv_load {
      bins at_zero = {LOAD_AT_ZERO};
      bins at_period = {LOAD_AT_PERIOD};
      bins both_at_zero = {LOAD_BOTH_AT_ZERO};
      bins both_at_period = {LOAD_BOTH_AT_PERIOD};
      bins immediate = {LOAD_IMMEDIATE};
      bins held_by_lock = {LOAD_HELD_BY_LOCK};
    }
    cp_compare: coverpoint cv_cmp {bins cmp_a = {0}; bins cmp_b = {1};}
    x_load_compare: cross cp_load, cp_compare;
  endgroup

  // Every action-qualifier event deciding an output, with every action.
  covergroup cg_action;
    cp_event: coverpoint cv_aq_evt {
      bins zero = {EVT_ZERO};
      bins period = {EVT_PERIOD};
      bins cau = {EVT_CAU};
      bins cad = {EVT_CAD};
      bins cbu = {EVT_CBU};
      bins cbd = {EVT_CBD};
    }
    cp_action: coverpoint cv_aq_act {bins clear = {1}; bins set = {2}; bins toggle = {3};}
    cp_output: coverpoint cv_aq_out {bins out_a = {0}; bins out_b = {1};}
    x_event_action: cross cp_event, cp_action;
  endgroup

  // Each dead-band mode (and source) turning each side on.
  covergroup cg_deadband;
    cp_mode: coverpoint cv_db_mode {
      bins complementary_src_a = {DB_COMP_SRC_A};
      bins complementary_src_b = {DB_COMP_SRC_B};
      bins inverted_src_a = {DB_INV_SRC_A};
      bins inverted_src_b = {DB_INV_SRC_B};
      bins independent = {DB_DUAL};
    }
    cp_side: coverpoint cv_side {bins high = {0}; bins low = {1};}
    x_mode_side: cross cp_mode, cp_side;
  endgroup

  // Each trip input starting each kind of trip: a one-shot or
  // cycle-by-cycle hit, the asynchronous gate, or a filtered hit with
  // neither latch enabled (status only).
  covergroup cg_trip_pin;
    cp_pin: coverpoint cv_trip_pin {bins pin[] = {[0 : NUM_TRIP - 1]};}
    cp_kind: coverpoint cv_trip_kind {
      bins one_shot = {KIND_OST};
      bins cycle_by_cycle = {KIND_CBC};
      bins asynchronous = {KIND_ASYNC};
      bins status_only = {KIND_STATUS_ONLY};
    }
    x_pin_kind: cross cp_pin, cp_kind;
  endgroup

  // The software sources and ends of a trip.
  covergroup cg_trip_soft;
    cp_soft: coverpoint cv_trip_soft {
      bins force_one_shot = {SOFT_FRC_OST};
      bins force_cycle_by_cycle = {SOFT_FRC_CBC};
      bins one_shot_cleared = {SOFT_OST_CLEARED};
      bins cycle_by_cycle_released = {SOFT_CBC_RELEASED};
    }
  endgroup

  // Each trip action on each side, at the start of a trip with outputs on.
  covergroup cg_trip_action;
    cp_action: coverpoint cv_trip_act {
      bins off = {0}; bins on = {1}; bins hold = {2}; bins off_spare_code = {3};
    }
    cp_side: coverpoint cv_side {bins high = {0}; bins low = {1};}
    x_action_side: cross cp_action, cp_side;
  endgroup

  // Sync in from the pin and from software, loading the phase or not, and
  // the direction a phase load takes.
  covergroup cg_sync_in;
    cp_source: coverpoint cv_sync_src {bins pin = {0}; bins software = {1};}
    cp_loads: coverpoint cv_sync_loads {bins ignored = {0}; bins phase_load = {1};}
    x_source_loads: cross cp_source, cp_loads;
  endgroup

  covergroup cg_phase_load;
    cp_direction: coverpoint cv_phase_dir {
      bins up_mode = {PHASE_UP_MODE};
      bins updown_at_zero = {PHASE_UPDOWN_AT_ZERO};
      bins updown_at_or_above_period = {PHASE_UPDOWN_AT_PERIOD};
      bins updown_phsdir_up = {PHASE_UPDOWN_DIR_UP};
      bins updown_phsdir_down = {PHASE_UPDOWN_DIR_DOWN};
    }
  endgroup

  // Every sync-out selection: a pulse from each source, and a source event
  // with the output off.
  covergroup cg_sync_out;
    cp_select: coverpoint cv_synco {
      bins none_with_event = {0}; bins sync_event = {1}; bins zero = {2}; bins compare_b0 = {3};
    }
  endgroup

  // Every ADC event selection of both outputs: off with the counter at its
  // value, up, down, either; first, n-th and skipped matches.
  covergroup cg_soc;
    cp_output: coverpoint cv_soc_idx {bins soca = {0}; bins socb = {1};}
    cp_direction: coverpoint cv_soc_dir {
      bins off = {0}; bins up = {1}; bins down = {2}; bins either = {3};
    }
    x_output_direction: cross cp_output, cp_direction;
  endgroup

  covergroup cg_soc_prescale;
    cp_output: coverpoint cv_soc_idx {bins soca = {0}; bins socb = {1};}
    cp_count: coverpoint cv_soc_count {
      bins every_match = {SOC_FIRST};
      bins nth_match = {SOC_NTH};
      bins skipped_match = {SOC_SKIPPED};
    }
    x_output_count: cross cp_output, cp_count;
  endgroup

  cg_timebase u_cg_timebase = new();
  cg_load u_cg_load = new();
  cg_action u_cg_action = new();
  cg_deadband u_cg_deadband = new();
  cg_trip_pin u_cg_trip_pin = new();
  cg_trip_soft u_cg_trip_soft = new();
  cg_trip_action u_cg_trip_action = new();
  cg_sync_in u_cg_sync_in = new();
  cg_phase_load u_cg_phase_load = new();
  cg_sync_out u_cg_sync_out = new();
  cg_soc u_cg_soc = new();
  cg_soc_prescale u_cg_soc_prescale = new();

  // The model's registers of the cycle, taken before its edge.
  bit cv_running;
  logic [31:0] cv_ctrl, cv_tz_sel;
  logic [31:0] cv_soc_reg[2];
  logic [31:0] cv_ch_ctrl[NUM_CH];
  logic [15:0] cv_cmpa_act[NUM_CH], cv_cmpb_act[NUM_CH];
  logic [15:0] cv_cmpa_shadow[NUM_CH], cv_cmpb_shadow[NUM_CH];
  bit cv_db_hi[NUM_CH], cv_db_lo[NUM_CH];
  bit cv_entry, cv_dir, cv_pin_sync, cv_sw_sync, cv_trip_before;
  logic [15:0] cv_cnt, cv_prd, cv_phase;
  logic [NUM_TRIP-1:0] cv_hit_before, cv_async_before, cv_async_now;

  task automatic cover_before_edge();
    cv_running = rst_n === 1'b1 && model.running();
    cv_ctrl = model.ctrl;
    cv_tz_sel = model.tz_sel;
    cv_soc_reg = model.soc_reg;
    cv_phase = model.phase[15:0];
    for (int ch = 0; ch < NUM_CH; ch++) begin
      cv_ch_ctrl[ch] = model.ch_ctrl[ch];
      cv_cmpa_act[ch] = model.cmpa_act[ch];
      cv_cmpb_act[ch] = model.cmpb_act[ch];
      cv_cmpa_shadow[ch] = model.cmpa_shadow[ch];
      cv_cmpb_shadow[ch] = model.cmpb_shadow[ch];
      cv_db_hi[ch] = model.db[ch].db_hi();
      cv_db_lo[ch] = model.db[ch].db_lo();
    end
    cv_entry = model.tb.entry;
    cv_cnt = model.tb.cnt;
    cv_dir = model.tb.dir;
    cv_prd = model.tb.prd;
    cv_pin_sync = model.tb.sync_s2 && !model.tb.sync_prev;
    cv_sw_sync = model.tb.swsync_q;
    cv_trip_before = model.last_trip;
    cv_hit_before = NUM_TRIP'(model.last_hit_vec);
    cv_async_before = cv_async_now;
    cv_async_now = trip_pins & NUM_TRIP'(model.tz_sel[23:16]);
  endtask

  // One compare's load in the cycle just stepped, or -1.
  function automatic int load_kind(logic [1:0] mode, logic [15:0] act_before,
                                   logic [15:0] shadow_before, logic [15:0] act_after);
    bit boundary;
    boundary = (mode == 2'd0 && model.last_zero) || (mode == 2'd1 && model.last_period)
        || (mode == 2'd2 && (model.last_zero || model.last_period));
    if (mode == 2'd3) return (act_after != act_before) ? LOAD_IMMEDIATE : -1;
    if (!boundary || shadow_before == act_before) return -1;
    if (cv_ctrl[2]) return LOAD_HELD_BY_LOCK;
    case (mode)
      2'd0: return LOAD_AT_ZERO;
      2'd1: return LOAD_AT_PERIOD;
      default: return model.last_zero ? LOAD_BOTH_AT_ZERO : LOAD_BOTH_AT_PERIOD;
    endcase
  endfunction

  task automatic cover_after_edge();
    bit sync_evt, cmpb0;
    if (!cv_running) begin
      cv_async_now = '0;
      return;
    end
    // Time base.
    cv_mode = int'(cv_ctrl[1]);
    cv_prescaled = int'(cv_ctrl[23:16] != 0);
    if (model.last_zero) begin
      cv_tb_evt = EVT_ZERO;
      u_cg_timebase.sample();
    end
    if (model.last_period) begin
      cv_tb_evt = EVT_PERIOD;
      u_cg_timebase.sample();
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      // Compare loads.
      cv_load =
          load_kind(cv_ch_ctrl[ch][1:0], cv_cmpa_act[ch], cv_cmpa_shadow[ch], model.cmpa_act[ch]);
      cv_cmp = 0;
      if (cv_load >= 0) u_cg_load.sample();
      cv_load =
          load_kind(cv_ch_ctrl[ch][3:2], cv_cmpb_act[ch], cv_cmpb_shadow[ch], model.cmpb_act[ch]);
      cv_cmp = 1;
      if (cv_load >= 0) u_cg_load.sample();
      // Action qualifier.
      if (model.last_aq_evt_a[ch] >= 0) begin
        cv_aq_evt = model.last_aq_evt_a[ch];
        cv_aq_act = int'(model.last_aq_act_a[ch]);
        cv_aq_out = 0;
        u_cg_action.sample();
      end
      if (model.last_aq_evt_b[ch] >= 0) begin
        cv_aq_evt = model.last_aq_evt_b[ch];
        cv_aq_act = int'(model.last_aq_act_b[ch]);
        cv_aq_out = 1;
        u_cg_action.sample();
      end
      // Dead band: a side turning on, with the mode it ran in.
      cv_db_mode = cv_ch_ctrl[ch][4] ? DB_DUAL : int'({cv_ch_ctrl[ch][5], cv_ch_ctrl[ch][6]});
      if (model.db[ch].db_hi() && !cv_db_hi[ch]) begin
        cv_side = 0;
        u_cg_deadband.sample();
      end
      if (model.db[ch].db_lo() && !cv_db_lo[ch]) begin
        cv_side = 1;
        u_cg_deadband.sample();
      end
      // Trip actions at the start of a trip, outputs enabled.
      if (model.last_trip && !cv_trip_before && cv_ctrl[6]) begin
        cv_trip_act = int'(cv_ch_ctrl[ch][9:8]);
        cv_side = 0;
        u_cg_trip_action.sample();
        cv_trip_act = int'(cv_ch_ctrl[ch][11:10]);
        cv_side = 1;
        u_cg_trip_action.sample();
      end
    end
    // Trip pins: a filtered hit starting, by the latches it enables, and the
    // asynchronous gate starting.
    for (int idx = 0; idx < NUM_TRIP; idx++) begin
      cv_trip_pin = idx;
      if (model.last_hit_vec[idx] && !cv_hit_before[idx]) begin
        if (cv_tz_sel[idx]) begin
          cv_trip_kind = KIND_OST;
          u_cg_trip_pin.sample();
        end
        if (cv_tz_sel[8+idx]) begin
          cv_trip_kind = KIND_CBC;
          u_cg_trip_pin.sample();
        end
        if (!cv_tz_sel[idx] && !cv_tz_sel[8+idx]) begin
          cv_trip_kind = KIND_STATUS_ONLY;
          u_cg_trip_pin.sample();
        end
      end
      if (cv_async_now[idx] && !cv_async_before[idx]) begin
        cv_trip_kind = KIND_ASYNC;
        u_cg_trip_pin.sample();
      end
    end
    if (model.last_frc_ost) begin
      cv_trip_soft = SOFT_FRC_OST;
      u_cg_trip_soft.sample();
    end
    if (model.last_frc_cbc) begin
      cv_trip_soft = SOFT_FRC_CBC;
      u_cg_trip_soft.sample();
    end
    if (model.last_ost_release) begin
      cv_trip_soft = SOFT_OST_CLEARED;
      u_cg_trip_soft.sample();
    end
    if (model.last_cbc_release) begin
      cv_trip_soft = SOFT_CBC_RELEASED;
      u_cg_trip_soft.sample();
    end
    // Sync in and the phase load's direction.
    sync_evt = cv_pin_sync || cv_sw_sync;
    cv_sync_loads = int'(cv_ctrl[4]);
    if (cv_pin_sync) begin
      cv_sync_src = 0;
      u_cg_sync_in.sample();
    end
    if (cv_sw_sync) begin
      cv_sync_src = 1;
      u_cg_sync_in.sample();
    end
    if (sync_evt && cv_ctrl[4]) begin
      if (!cv_ctrl[1]) cv_phase_dir = PHASE_UP_MODE;
      else if (cv_phase == 0) cv_phase_dir = PHASE_UPDOWN_AT_ZERO;
      else if (cv_phase >= cv_prd) cv_phase_dir = PHASE_UPDOWN_AT_PERIOD;
      else cv_phase_dir = cv_ctrl[5] ? PHASE_UPDOWN_DIR_DOWN : PHASE_UPDOWN_DIR_UP;
      u_cg_phase_load.sample();
    end
    // Sync out: a pulse and its source, or a source event with the output off.
    cmpb0 = model.last_cbu[0] || model.last_cbd[0];
    if (model.tb.sync_o) begin
      cv_synco = int'(cv_ctrl[9:8]);
      u_cg_sync_out.sample();
    end else if (cv_ctrl[9:8] == 2'd0 && (sync_evt || model.last_zero || cmpb0)) begin
      cv_synco = 0;
      u_cg_sync_out.sample();
    end
    // ADC events.
    for (int idx = 0; idx < 2; idx++) begin
      cv_soc_idx = idx;
      if (cv_entry && cv_cnt == cv_soc_reg[idx][15:0] && cv_soc_reg[idx][17:16] == 2'd0) begin
        cv_soc_dir = 0;
        u_cg_soc.sample();
      end
      if (model.soc[idx]) begin
        cv_soc_dir = int'(cv_soc_reg[idx][17:16]);
        u_cg_soc.sample();
      end
      if (model.last_soc_match[idx]) begin
        if (!model.soc[idx]) cv_soc_count = SOC_SKIPPED;
        else cv_soc_count = (cv_soc_reg[idx][23:20] == 0) ? SOC_FIRST : SOC_NTH;
        u_cg_soc_prescale.sample();
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Stimulus helpers
  // -------------------------------------------------------------------------
  function automatic logic [11:0] ch_addr(int ch, logic [11:0] offset);
    return 12'h100 + 12'(ch) * 12'h020 + offset;
  endfunction

  // One to four time units, inside the first half of a cycle.
  task automatic short_delay();
    case ($urandom_range(
        3, 0
    ))
      0: #1;
      1: #2;
      2: #3;
      default: #4;
    endcase
  endtask

  // Waits into the first half of a cycle (where asynchronous inputs change).
  task automatic first_half();
    @(posedge clk);
    short_delay();
  endtask

  // A pulse on a trip pin, from the first half of a cycle, len cycles long.
  task automatic trip_pulse(int idx, int unsigned len);
    first_half();
    trip_pins[idx] = 1'b1;
    repeat (len) @(posedge clk);
    short_delay();
    trip_pins[idx] = 1'b0;
  endtask

  task automatic sync_pulse(int unsigned len);
    first_half();
    sync_pin = 1'b1;
    repeat (len) @(posedge clk);
    short_delay();
    sync_pin = 1'b0;
  endtask

  // Reset in operation: asserted in the first half of a cycle for 1 to 3
  // cycles, then the block's own reset release (two edges) before the next
  // bus access.
  task automatic reset_in_operation();
    first_half();
    rst_n = 1'b0;
    cov_resets++;
    // Held across at least one edge: the synchronizer's own assertion sees
    // the reset only at edges.
    repeat ($urandom_range(3, 1)) @(posedge clk);
    short_delay();
    rst_n = 1'b1;
    repeat (4) @(u_bus.cb);
    bus.reset_seen();
    bus.idle(1);
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data);
    bus.write_ok(addr, data);
  endtask

  // Writes a whole register program, the time base last (enables run together).
  task automatic load_program(pwm_tb_program_pkg::pwm_program prog);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      wr(ch_addr(ch, C_CTRL), prog.ch_ctrl[ch]);
      wr(ch_addr(ch, C_CMPA), 32'(prog.cmpa[ch]));
      wr(ch_addr(ch, C_CMPB), 32'(prog.cmpb[ch]));
      wr(ch_addr(ch, C_AQ_A), prog.aq_a[ch]);
      wr(ch_addr(ch, C_AQ_B), prog.aq_b[ch]);
      wr(ch_addr(ch, C_DB), prog.db_delay[ch]);
    end
    wr(A_PERIOD, 32'(prog.period));
    wr(A_PHASE, 32'(prog.phase));
    wr(A_TZ_SEL, {8'd0, prog.async_en, prog.cbc_en, prog.ost_en});
    wr(A_TZ_FILT, 32'(prog.filter));
    wr(A_SOCA, prog.soca);
    wr(A_SOCB, prog.socb);
    wr(A_IRQ_EN, prog.irq_en);
    wr(A_STATUS, 32'hFFFF_FFFF);
    wr(A_CTRL, program_ctrl(prog));
  endtask

  // The CTRL value of a program: running, outputs enabled.
  function automatic logic [31:0] program_ctrl(pwm_tb_program_pkg::pwm_program prog);
    return CTRL_EN | CTRL_OE | (prog.updown ? CTRL_UPDOWN : 0) | (prog.prd_imm ? CTRL_PRD_IMM : 0)
        | (prog.phsen ? CTRL_PHSEN : 0) | (32'(prog.phsdir) << 5) | (32'(prog.synco_sel) << 8)
        | (32'(prog.prescale) << 16);
  endfunction

  // Any address the block answers with an error.
  function automatic logic [11:0] bad_address();
    case ($urandom_range(
        4, 0
    ))
      0: return 12'(4 * $urandom_range(12'h0FC / 4, 12'h038 / 4));
      // A channel block above CFG.num_ch, or 0x200 and above if every
      // channel block is mapped.
      1:
      return (NUM_CH < 8) ? ch_addr(
          $urandom_range(7, NUM_CH), 12'(4 * $urandom_range(7, 0))
      ) : 12'(4 * $urandom_range(
          12'hFFC / 4, 12'h200 / 4
      ));
      2: return 12'(4 * $urandom_range(12'hFFC / 4, 12'h200 / 4));
      3: return 12'h038;
      default: return 12'h200;
    endcase
  endfunction

  function automatic logic [11:0] read_only_address();
    case ($urandom_range(
        5, 0
    ))
      0: return A_ID;
      1: return A_COUNT;
      2: return A_PERIOD_ACT;
      3: return A_TZ_STATE;
      4: return ch_addr($urandom_range(NUM_CH - 1, 0), C_CMP_ACT);
      default: return ch_addr($urandom_range(NUM_CH - 1, 0), C_OUT_STATE);
    endcase
  endfunction

  function automatic logic [11:0] any_mapped_address();
    if ($urandom_range(1, 0) == 0) return 12'(4 * $urandom_range(13, 0));
    return ch_addr($urandom_range(NUM_CH - 1, 0), 12'(4 * $urandom_range(7, 0)));
  endfunction

  // Low two address bits are ignored: sometimes set them.
  function automatic logic [11:0] with_low_bits(logic [11:0] addr);
    return addr | 12'($urandom_range(3, 0) == 0 ? $urandom_range(3, 1) : 0);
  endfunction

  // A write and a read in the next cycle (the read data is checked by the
  // monitor against the model).
  task automatic write_then_read(logic [11:0] waddr, logic [31:0] wdata, logic [11:0] raddr);
    cmn_pkg::reg_rsp_t rsp;
    bus.drive_cycle(cmn_tb_pkg::cmn_bus_driver::make_req(1'b1, waddr, wdata), rsp);
    bus.drive_cycle(cmn_tb_pkg::cmn_bus_driver::make_req(1'b0, raddr), rsp);
    bus.idle(1);
    cov_write_then_read++;
  endtask

  // One random operation of the random phase.
  task automatic random_operation(pwm_tb_program_pkg::pwm_program prog);
    int unsigned choice;
    logic [31:0] rdata;
    bit error;
    int ch;
    ch = $urandom_range(NUM_CH - 1, 0);
    choice = $urandom_range(99, 0);
    if (choice < 20) begin
      bus.idle($urandom_range(40, 1));
    end else if (choice < 34) begin
      // Shadow update at a random cycle.
      case ($urandom_range(
          2, 0
      ))
        0: wr(ch_addr(ch, C_CMPA), 32'(prog.pick_compare()));
        1: wr(ch_addr(ch, C_CMPB), 32'(prog.pick_compare()));
        default: wr(A_PERIOD, 32'($urandom_range(int'(prog.period) + 3, 0)));
      endcase
    end else if (choice < 38) begin
      // Global lock: every channel's shadows, one boundary.
      wr(A_CTRL, model.ctrl | CTRL_LOCK);
      for (int idx = 0; idx < NUM_CH; idx++) begin
        wr(ch_addr(idx, C_CMPA), 32'(prog.pick_compare()));
      end
      bus.idle($urandom_range(30, 0));
      wr(A_CTRL, model.ctrl & ~CTRL_LOCK);
      cov_lock_boundary++;
    end else if (choice < 48) begin
      bus.read(with_low_bits(any_mapped_address()), rdata, error);
    end else if (choice < 53) begin
      // Status: read, then clear a random set of bits with random strobes.
      bus.read(A_STATUS, rdata, error);
      bus.write(A_STATUS, $urandom, 4'($urandom), error);
    end else if (choice < 57) begin
      wr(A_STATUS, ST_OST);
    end else if (choice < 60) begin
      wr(A_CMD, ($urandom_range(1, 0) == 0) ? CMD_FRC_OST : CMD_FRC_CBC);
    end else if (choice < 63) begin
      wr(A_CMD, CMD_SWSYNC);
    end else if (choice < 70) begin
      // Trip pulse on a random pin, in the background (half of these
      // draws), or a one-shot clear.
      automatic int idx = $urandom_range(NUM_TRIP - 1, 0);
      automatic int unsigned len = $urandom_range(3, 0) == 0 ? 1 : $urandom_range(40, 1);
      if ($urandom_range(1, 0) == 0) begin
        wr(A_STATUS, ST_OST);
      end else if (!trip_pins[idx]) begin
        fork
          trip_pulse(idx, len);
        join_none
      end
    end else if (choice < 74) begin
      if (!sync_pin) begin
        fork
          sync_pulse($urandom_range(6, 1));
        join_none
      end
    end else if (choice < 80) begin
      // A channel register changed in mid-period.
      case ($urandom_range(
          3, 0
      ))
        0: wr(ch_addr(ch, C_CTRL), $urandom & 32'h0000_0F7F);
        1: wr(ch_addr(ch, C_AQ_A), prog.pick_actions(1'b0));
        2: wr(ch_addr(ch, C_AQ_B), prog.pick_actions(1'b1));
        default: wr(ch_addr(ch, C_DB), {6'd0, prog.pick_delay(), 6'd0, prog.pick_delay()});
      endcase
    end else if (choice < 84) begin
      // A global register changed: mode, immediate period, OE, prescaler.
      case ($urandom_range(
          4, 0
      ))
        0: wr(A_CTRL, model.ctrl ^ CTRL_UPDOWN);
        1: wr(A_CTRL, model.ctrl ^ CTRL_PRD_IMM);
        2: wr(A_CTRL, model.ctrl ^ CTRL_OE);
        3: wr(A_TZ_SEL, $urandom & 32'h00FF_FFFF);
        default: wr(A_TZ_FILT, 32'($urandom_range(6, 0)));
      endcase
      if (!model.ctrl[6] && $urandom_range(1, 0) == 0) wr(A_CTRL, model.ctrl | CTRL_OE);
    end else if (choice < 90) begin
      // Partial strobes on a writable register (including none).
      automatic logic [11:0] addr = any_mapped_address();
      bus.write(addr, $urandom, 4'($urandom), error);
      cov_partial_strobes++;
      // A random CTRL (lock, a long prescaler, outputs off) stays for a
      // while, then the program's comes back.
      if ((addr & 12'hFFC) == A_CTRL) begin
        bus.idle($urandom_range(60, 1));
        wr(A_CTRL, program_ctrl(prog));
      end
    end else if (choice < 97) begin
      // Bad accesses.
      cov_bad_accesses++;
      case ($urandom_range(
          2, 0
      ))
        0: bus.expect_read_error(with_low_bits(bad_address()));
        1: bus.expect_write_error(with_low_bits(bad_address()), $urandom, 4'($urandom));
        default: bus.expect_write_error(with_low_bits(read_only_address()), $urandom, 4'($urandom));
      endcase
    end else if (choice < 98) begin
      reset_in_operation();
      load_program(prog);
    end else if (choice < 99) begin
      // Back-to-back requests, one per cycle.
      cmn_pkg::reg_rsp_t rsp;
      for (int idx = 0; idx < 6; idx++) begin
        bus.drive_cycle(cmn_tb_pkg::cmn_bus_driver::make_req(1'b0, any_mapped_address()), rsp);
      end
      bus.idle(1);
    end else begin
      // A shadow write and, in the very next cycle, a read of its active
      // register: the immediate modes show the new value at once.
      case ($urandom_range(
          2, 0
      ))
        0: write_then_read(ch_addr(ch, C_CMPA), 32'(prog.pick_compare()), ch_addr(ch, C_CMP_ACT));
        1: write_then_read(ch_addr(ch, C_CMPB), 32'(prog.pick_compare()), ch_addr(ch, C_CMP_ACT));
        default:
        write_then_read(A_PERIOD, 32'($urandom_range(int'(prog.period) + 3, 0)), A_PERIOD_ACT);
      endcase
    end
  endtask

  // -------------------------------------------------------------------------
  // Directed corners
  // -------------------------------------------------------------------------
  // Base setup for a directed corner: outputs off, trips released, a simple
  // time base; complementary dead band at the minimum on every channel.
  task automatic directed_setup(bit updown, logic [15:0] period, logic [31:0] aq_a,
                                logic [15:0] cmpa);
    wr(A_CTRL, 32'h0);
    wr(A_TZ_SEL, 32'h0);
    wr(A_TZ_FILT, 32'h0);
    wr(A_IRQ_EN, 32'h0);
    wr(A_PERIOD, 32'(period));
    for (int ch = 0; ch < NUM_CH; ch++) begin
      wr(ch_addr(ch, C_CTRL), 32'h0);
      wr(ch_addr(ch, C_AQ_A), aq_a);
      wr(ch_addr(ch, C_AQ_B), 32'h0);
      wr(ch_addr(ch, C_CMPA), 32'(cmpa));
      wr(ch_addr(ch, C_DB), 32'h0);  // clamped to the minimum
    end
    // Let a trip latched earlier clear, then start.
    wr(A_STATUS, 32'hFFFF_FFFF);
    wr(A_CTRL, CTRL_EN | CTRL_OE | (updown ? CTRL_UPDOWN : 0));
  endtask

  // Pins of channel 0 over a window: the number of level changes of each
  // side, and whether each side was on at all.
  task automatic watch_pins(int unsigned cycles, output int unsigned hi_changes,
                            output int unsigned lo_changes, output bit hi_seen, output bit lo_seen,
                            output bit hi_always, output bit lo_always);
    logic hi_prev, lo_prev;
    @(negedge clk);
    hi_prev = pwm_hi[0];
    lo_prev = pwm_lo[0];
    {hi_changes, lo_changes} = '0;
    hi_seen = hi_prev;
    lo_seen = lo_prev;
    hi_always = hi_prev;
    lo_always = lo_prev;
    repeat (cycles) begin
      @(negedge clk);
      if (pwm_hi[0] !== hi_prev) hi_changes++;
      if (pwm_lo[0] !== lo_prev) lo_changes++;
      hi_prev = pwm_hi[0];
      lo_prev = pwm_lo[0];
      hi_seen |= hi_prev;
      lo_seen |= lo_prev;
      hi_always &= hi_prev;
      lo_always &= lo_prev;
    end
    @(u_bus.cb);
  endtask

  // 0% and 100% duty in both modes: one side steady on, the other steady
  // off, not one glitch, over several periods.
  task automatic directed_duty_extremes();
    int unsigned hi_changes, lo_changes;
    bit hi_seen, lo_seen, hi_always, lo_always;
    localparam logic [15:0] PRD = 16'd20;
    bit case_updown[4] = '{1'b0, 1'b0, 1'b1, 1'b1};
    logic [31:0] case_aq[4] = '{32'h012, 32'h012, 32'h060, 32'h060};
    logic [15:0] case_cmpa[4] = '{16'd0, PRD + 16'd1, 16'd0, PRD};
    bit case_full[4] = '{1'b0, 1'b1, 1'b1, 1'b0};
    string case_name[4] = '{
        "up mode, compare 0: 0%",
        "up mode, compare above the period: 100%",
        "up-down mode, compare 0: 100%",
        "up-down mode, compare at the period: 0%"
    };
    for (int idx = 0; idx < 4; idx++) begin
      directed_setup(case_updown[idx], PRD, case_aq[idx], case_cmpa[idx]);
      bus.idle(3 * int'(PRD) + 3 * MIN_DEAD);
      watch_pins(6 * int'(PRD), hi_changes, lo_changes, hi_seen, lo_seen, hi_always, lo_always);
      report.check(hi_changes == 0 && lo_changes == 0, $sformatf(
                   "%s: pins changed (%0d high-side, %0d low-side changes)",
                   case_name[idx],
                   hi_changes,
                   lo_changes
                   ));
      if (case_full[idx]) begin
        report.check(hi_always && !lo_seen, $sformatf("%s: high side not steady on", case_name[idx]
                     ));
      end else begin
        report.check(lo_always && !hi_seen, $sformatf("%s: low side not steady on", case_name[idx]
                     ));
      end
    end
  endtask

  // Compare equal to the period in both modes: the model checks each cycle;
  // here the high side must be on at some point and switch every period.
  task automatic directed_compare_at_period();
    int unsigned hi_changes, lo_changes;
    bit hi_seen, lo_seen, hi_always, lo_always;
    localparam logic [15:0] PRD = 16'd30;
    // Up mode: set at zero, clear at compare = period: on for PRD ticks.
    directed_setup(1'b0, PRD, 32'h012, PRD);
    bus.idle(2 * int'(PRD));
    watch_pins(4 * (int'(PRD) + 1), hi_changes, lo_changes, hi_seen, lo_seen, hi_always, lo_always);
    // The source is low for one tick a period: the high side drops for that
    // tick and its turn-on delay; the low side's command is shorter than
    // its delay and never turns it on.
    report.check(
        hi_changes >= 6 && lo_changes == 0 && !lo_seen, $sformatf(
        "up mode, compare at the period: %0d/%0d pin changes in 4 periods", hi_changes, lo_changes
        ));
    // Up-down mode, compare at the period with CAU set, CAD clear: CAD at the
    // period, no CAU: 0% (the period counts as down).
    directed_setup(1'b1, PRD, 32'h060, PRD);
    bus.idle(4 * int'(PRD));
    watch_pins(4 * int'(PRD), hi_changes, lo_changes, hi_seen, lo_seen, hi_always, lo_always);
    report.check(!hi_seen && hi_changes == 0, "up-down mode, compare at the period: high side on");
  endtask

  // A compare written in the boundary cycle itself: the write lands in the
  // shadow and moves at the next boundary (the model holds that rule).
  task automatic directed_boundary_write();
    localparam logic [15:0] PRD = 16'd12;
    directed_setup(1'b0, PRD, 32'h012, 16'd4);
    for (int attempt = 0; attempt < 6; attempt++) begin
      // After this edge the model holds the coming cycle: wait until the
      // coming cycle is a zero-event (or period-event) cycle.
      int unsigned waited = 0;
      do begin
        bus.idle(1);
        waited++;
      end while (!(model.tb.entry && (model.tb.cnt == 0 || model.tb.cnt == model.tb.prd)) &&
                 waited < 1000);
      report.check(waited < 1000, "no boundary cycle to write in");
      wr(ch_addr(0, C_CMPA), 32'($urandom_range(int'(PRD), 1)));
      if (attempt == 2) wr(ch_addr(0, C_CTRL), 32'h1);  // load at period from now on
      if (attempt == 4) wr(ch_addr(0, C_CTRL), 32'h2);  // load at both
    end
    // Every load mode, and the immediate period: a shadow write, then the
    // active register read in the very next cycle, locked and unlocked.
    for (int mode = 0; mode < 4; mode++) begin
      wr(ch_addr(0, C_CTRL), 32'(mode) | (32'(mode) << 2));
      write_then_read(ch_addr(0, C_CMPA), 32'($urandom_range(int'(PRD), 1)), ch_addr(0, C_CMP_ACT));
      write_then_read(ch_addr(0, C_CMPB), 32'($urandom_range(int'(PRD), 1)), ch_addr(0, C_CMP_ACT));
    end
    wr(A_CTRL, model.ctrl | CTRL_PRD_IMM);
    write_then_read(A_PERIOD, 32'(PRD + 16'd2), A_PERIOD_ACT);
    wr(A_CTRL, model.ctrl | CTRL_LOCK);
    write_then_read(A_PERIOD, 32'(PRD), A_PERIOD_ACT);
    write_then_read(ch_addr(0, C_CMPA), 32'd3, ch_addr(0, C_CMP_ACT));
    wr(A_CTRL, model.ctrl & ~(CTRL_LOCK | CTRL_PRD_IMM));
    bus.idle(3 * int'(PRD));
  endtask

  // Dead time longer than the pulse: the side never turns on.
  task automatic directed_dead_longer_than_pulse();
    int unsigned hi_changes, lo_changes;
    bit hi_seen, lo_seen, hi_always, lo_always;
    localparam logic [15:0] PRD = 16'd30;
    directed_setup(1'b0, PRD, 32'h012, 16'd10);  // high for 10 clocks a period
    wr(ch_addr(0, C_DB), {6'd0, 10'd5, 6'd0, 10'd40});  // RED 40 > 10, FED 5 (clamped to 8)
    bus.idle(3 * int'(PRD));
    watch_pins(4 * int'(PRD), hi_changes, lo_changes, hi_seen, lo_seen, hi_always, lo_always);
    report.check(!hi_seen, "rising-edge delay longer than the pulse: high side turned on");
    report.check(lo_changes >= 6, $sformatf(
                 "rising-edge delay longer than the pulse: low side changed %0d times", lo_changes
                 ));
  endtask

  // The clamp: a delay below CFG's minimum reads back as the minimum, and
  // the pins show at least the minimum both-off gap.
  task automatic directed_dead_clamp();
    logic [31:0] rdata;
    for (int value = 0; value <= int'(MIN_DEAD) + 1; value++) begin
      automatic logic [9:0] want = (value < int'(MIN_DEAD)) ? 10'(MIN_DEAD) : 10'(value);
      wr(ch_addr(0, C_DB), {6'd0, 10'(value), 6'd0, 10'(value)});
      bus.read_check(ch_addr(0, C_DB), {6'd0, want, 6'd0, want}, '1, "clamped delay");
    end
    // Byte strobes merge before the clamp: low byte 0 with the upper bits 0.
    bus.write_ok(ch_addr(1, C_DB), 32'h0000_0000, 4'b0001);
    bus.read_check(ch_addr(1, C_DB), {6'd0, 10'(MIN_DEAD), 6'd0, 10'(MIN_DEAD)}, '1,
                   "low byte written 0");
    directed_setup(1'b0, 16'd25, 32'h012, 16'd12);
    bus.idle(200);
  endtask

  // Trip latency, synchronized path (no asynchronous gate), filter 0 and 3,
  // both one-shot and cycle-by-cycle, raised at random cycles; a trip in
  // the dead time; a cycle-by-cycle trip released at the period start.
  task automatic directed_trips();
    localparam logic [15:0] PRD = 16'd40;
    for (int rep = 0; rep < 16; rep++) begin
      automatic int unsigned filter = (rep % 4 == 3) ? 3 : 0;
      automatic bit use_cbc = rep[0];
      directed_setup(1'b0, PRD, 32'h012, 16'd20);
      wr(A_TZ_SEL, use_cbc ? 32'h0000_0100 : 32'h0000_0001);
      wr(A_TZ_FILT, 32'(filter));
      bus.idle($urandom_range(3 * int'(PRD), int'(PRD)));
      // Half of them with a pin on, half in the dead time of channel 0.
      if (rep < 8) begin
        int unsigned waited = 0;
        while ((pwm_hi | pwm_lo) == '0 && waited < 1000) begin
          bus.idle(1);
          waited++;
        end
      end else begin
        int unsigned waited = 0;
        do begin
          bus.idle(1);
          waited++;
        end while (!(in_dead_time(
            0
        ) && gap_count[0] < DEAD_TIME_TRIP_BEFORE) && waited < 1000);
        report.check(waited < 1000, "no dead time of channel 0 to trip in");
      end
      trip_pulse(0, filter + $urandom_range(12, 4));
      bus.idle(2 * int'(PRD) + 5);
      if (!use_cbc) wr(A_STATUS, ST_OST);
      bus.idle(int'(PRD));
    end
    // The filter at its largest length: the pin trips only after 256 clocks
    // high at the synchronizer's output, where the run counter saturates.
    directed_setup(1'b0, PRD, 32'h012, 16'd20);
    wr(A_TZ_SEL, 32'h0000_0100);
    wr(A_TZ_FILT, 32'd255);
    bus.idle(2 * int'(PRD));
    fork
      trip_pulse(0, 300);
    join_none
    bus.idle(240);
    bus.read_check(A_TZ_STATE, 32'h0, 32'h6, "filter 255: tripped before 256 clocks");
    bus.idle(30);
    bus.read_check(A_TZ_STATE, 32'h6, 32'h6, "filter 255: no trip after 256 clocks");
    bus.idle(60);
    // Software forces.
    directed_setup(1'b1, PRD, 32'h060, 16'd10);
    bus.idle(100);
    wr(A_CMD, CMD_FRC_CBC);
    bus.idle(3 * int'(PRD));
    wr(A_CMD, CMD_FRC_OST);
    bus.idle(2 * int'(PRD));
    wr(A_STATUS, ST_OST);
    bus.idle(2 * int'(PRD));
  endtask

  // Asynchronous trip with the clock stopped: the pins go off with no edge,
  // and come back to their registers when the pin falls.
  bit async_stopped_ok = 1'b0;
  bit clock_stopped = 1'b0;
  int unsigned stopped_pin_events = 0;

  // While the clock is stopped and the asynchronous trip pin is high, no
  // pin may be on at any time, not only at the sampled instants.
  always @(pwm_hi or pwm_lo or trip_pins) begin
    if (clock_stopped) begin
      stopped_pin_events++;
      if (trip_pins[1] === 1'b1 && (pwm_hi | pwm_lo) != '0) begin
        #0;
        if (trip_pins[1] === 1'b1 && (pwm_hi | pwm_lo) != '0) begin
          report.error($sformatf(
                       "clock stopped, asynchronous trip high: pins hi %b lo %b on", pwm_hi, pwm_lo
                       ));
        end
      end
    end
  end
  task automatic directed_async_trip_clock_stopped();
    longint unsigned edges_before;
    bit all_ok;
    logic [NUM_CH-1:0] hi_before, lo_before;
    all_ok = 1'b1;
    for (int rep = 0; rep < 4; rep++) begin
      directed_setup(1'b0, 16'd30, 32'h012, 16'd15);
      wr(A_TZ_SEL, 32'h0002_0002);  // trip 1: asynchronous gate and one-shot
      bus.idle($urandom_range(120, 60));
      begin
        int unsigned waited = 0;
        while ((pwm_hi | pwm_lo) == '0 && waited < 1000) begin
          bus.idle(1);
          waited++;
        end
      end
      // Stop the clock low, just after a falling edge.
      @(negedge clk);
      clk_enable = 1'b0;
      clock_stopped = 1'b1;
      edges_before = rising_edges;
      hi_before = pwm_hi;
      lo_before = pwm_lo;
      #(7 * HALF_PERIOD);
      all_ok &= (hi_before | lo_before) != '0;
      trip_pins[1] = 1'b1;
      #1;
      all_ok &= pwm_hi == '0 && pwm_lo == '0;
      report.check(pwm_hi == '0 && pwm_lo == '0, $sformatf(
                   "asynchronous trip, clock stopped: pins hi %b lo %b still on", pwm_hi, pwm_lo));
      #(20 * HALF_PERIOD);
      report.check(pwm_hi == '0 && pwm_lo == '0,
                   "asynchronous trip, clock stopped: pins came back");
      report.check(rising_edges == edges_before,
                   "asynchronous trip test: the clock was not stopped");
      all_ok &= rising_edges == edges_before;
      if (rep[0]) begin
        // The pin falls with the clock still stopped: the registers show.
        trip_pins[1] = 1'b0;
        #1;
        report.check(pwm_hi == hi_before && pwm_lo == lo_before,
                     "asynchronous trip released, clock stopped: pins not back to their registers");
        all_ok &= pwm_hi == hi_before && pwm_lo == lo_before;
      end
      #(3 * HALF_PERIOD);
      clock_stopped = 1'b0;
      clk_enable = 1'b1;
      repeat (8) @(posedge clk);
      #1 trip_pins[1] = 1'b0;
      @(u_bus.cb);
      bus.idle(20);
      wr(A_STATUS, ST_OST);
      bus.idle(10);
    end
    async_stopped_ok = all_ok && stopped_pin_events > 0;
  endtask

  // Every kind of bad access, and the registers unchanged after them.
  task automatic directed_bad_accesses();
    logic [11:0] addr;
    for (logic [11:0] word = 12'h038; word <= 12'h0FC; word += 12'h004) begin
      bus.expect_read_error(word);
    end
    bus.expect_write_error(12'h038, 32'hFFFF_FFFF);
    bus.expect_write_error(12'h0FC, 32'hFFFF_FFFF);
    for (int ch = NUM_CH; ch < 8; ch++) begin
      for (int reg_idx = 0; reg_idx < 8; reg_idx++) begin
        bus.expect_read_error(ch_addr(ch, 12'(4 * reg_idx)));
        bus.expect_write_error(ch_addr(ch, 12'(4 * reg_idx)), $urandom);
      end
    end
    bus.expect_read_error(12'h200);
    bus.expect_write_error(12'h200, $urandom);
    bus.expect_read_error(12'hFFC);
    bus.expect_write_error(12'hFFF, $urandom);
    // Read-only registers, with every strobe pattern class.
    bus.expect_write_error(A_ID, $urandom);
    bus.expect_write_error(A_COUNT, $urandom, 4'b0000);
    bus.expect_write_error(A_PERIOD_ACT, $urandom, 4'b0011);
    bus.expect_write_error(A_TZ_STATE, $urandom);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bus.expect_write_error(ch_addr(ch, C_CMP_ACT), $urandom);
      bus.expect_write_error(ch_addr(ch, C_OUT_STATE), $urandom, 4'b1000);
    end
    // A write with no strobe to a writable register: no error, no change.
    bus.write_ok(A_CTRL, 32'hFFFF_FFFF, 4'b0000);
    // Every register read back: the monitor compares the read data with the
    // model's; here only the error bit is checked.
    for (int word = 0; word <= 13; word++) bus.read_check(12'(4 * word), 32'h0, 32'h0);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int reg_idx = 0; reg_idx < 8; reg_idx++) begin
        addr = ch_addr(ch, 12'(4 * reg_idx));
        bus.read_check(addr, 32'h0, 32'h0);
      end
    end
    bus.read_check(A_ID, {16'h5057, 4'(NUM_TRIP), 4'(NUM_CH), 8'h01}, '1, "ID");
    cov_bad_accesses++;
  endtask

  // The reset pulse of +test=reset_glitch, in time units after a rising
  // edge: the clock is high for HALF_PERIOD and low for HALF_PERIOD, so the
  // pulse falls 1 into the low phase and rises 2 later, before the next
  // rising edge (no edge sees rst_ni low).
  localparam int unsigned GLITCH_FALL = HALF_PERIOD + 1;
  localparam int unsigned GLITCH_WIDTH = 2;

  // Every output is 0 during reset (Interfaces), the response included.
  function automatic void expect_outputs_off(string when);
    report.check(
        pwm_hi === '0 && pwm_lo === '0 && soc === '0 && sync_out === 1'b0 &&
                     irq === 1'b0 && u_bus.rsp.valid === 1'b0,
        $sformatf(
        "reset_glitch: %s: hi %b lo %b soc %b sync_o %b irq %b rsp.valid %b, all 0 due",
        when,
        pwm_hi,
        pwm_lo,
        soc,
        sync_out,
        irq,
        u_bus.rsp.valid
        ));
  endfunction

  // A reset pulse shorter than a cycle between two edges, after 20 cycles
  // with no bus request, with the outputs running and the interrupt on:
  // every output off at once, requests dropped up to the second edge after
  // the pulse, answered from the third, reset values read back, then the
  // duty corners run normally.
  task automatic directed_reset_glitch();
    int unsigned cycles_on;
    cmn_pkg::reg_rsp_t rsp;
    directed_setup(1'b0, 16'd20, 32'h012, 16'd10);
    wr(A_SOCA, 32'h0001_0005);
    wr(A_IRQ_EN, 32'h1);
    bus.idle(25);
    bus.read_check(A_CTRL, CTRL_EN | CTRL_OE, '1, "CTRL before the reset pulse");
    bus.read_check(A_IRQ_EN, 32'h1, '1, "IRQ_EN before the reset pulse");
    bus.read_check(A_PERIOD, 32'd20, '1, "PERIOD before the reset pulse");
    bus.read_check(ch_addr(0, C_AQ_A), 32'h012, '1, "AQ_A before the reset pulse");
    cycles_on = 0;
    repeat (20) begin
      bus.idle(1);
      if (|pwm_hi || |pwm_lo) cycles_on++;
    end
    report.check(cycles_on > 0, "reset_glitch: no output on in the 20 cycles before the pulse");
    #(GLITCH_FALL);
    report.check(irq === 1'b1, $sformatf(
                 "reset_glitch: irq_o %b just before the reset pulse, 1 due", irq));
    rst_n = 1'b0;
    cov_resets++;
    #1;
    expect_outputs_off("1 time unit into the reset pulse");
    #(GLITCH_WIDTH - 1);
    rst_n = 1'b1;
    // The monitor stepped the model over the coming edge in the middle of
    // the cycle, before the pulse reset it: the model takes that edge
    // again, from reset (the edge sees rst_ni high).
    model.edge_step(u_bus.req, 8'(trip_pins), sync_pin, rst_n);
    #1;
    expect_outputs_off("after the reset pulse, before the next edge");
    bus.check_rule = 1'b0;
    @(u_bus.cb);
    expect_outputs_off("at the first edge after the reset pulse");
    // Reads of ID presented at the second and third edge after the pulse:
    // the block is still in reset at the second, the third is the first
    // to sample the bus.
    bus.drive_cycle(cmn_tb_pkg::cmn_bus_driver::make_req(1'b0, A_ID), rsp);
    report.check(rsp.valid === 1'b0, "reset_glitch: a response at the second edge after the pulse");
    bus.drive_cycle(cmn_tb_pkg::cmn_bus_driver::make_req(1'b0, A_ID), rsp);
    report.check(rsp.valid === 1'b0,
                 "reset_glitch: the read at the second edge after the pulse was answered");
    bus.drive_cycle('0, rsp);
    report.check(
        rsp.valid === 1'b1 && rsp.error === 1'b0 &&
                     rsp.rdata === {16'h5057, 4'(NUM_TRIP), 4'(NUM_CH), 8'h01},
        $sformatf(
        "reset_glitch: the read of ID at the third edge after the pulse answered valid %b error %b rdata 0x%08h, ID due",
        rsp.valid,
        rsp.error,
        rsp.rdata
        ));
    bus.reset_seen();
    bus.check_rule = 1'b1;
    bus.idle(1);
    // Reset values (Registers).
    bus.read_check(A_CTRL, 32'h0, '1, "CTRL after the reset pulse");
    bus.read_check(A_PERIOD, 32'h0, '1, "PERIOD after the reset pulse");
    bus.read_check(A_PHASE, 32'h0, '1, "PHASE after the reset pulse");
    bus.read_check(A_COUNT, 32'h0, '1, "COUNT after the reset pulse");
    bus.read_check(A_PERIOD_ACT, 32'h0, '1, "PERIOD_ACT after the reset pulse");
    bus.read_check(A_STATUS, 32'h0, '1, "STATUS after the reset pulse");
    bus.read_check(A_IRQ_EN, 32'h0, '1, "IRQ_EN after the reset pulse");
    bus.read_check(A_TZ_FILT, 32'h0, '1, "TZ_FILT after the reset pulse");
    bus.read_check(A_SOCA, 32'h0, '1, "SOCA after the reset pulse");
    bus.read_check(A_SOCB, 32'h0, '1, "SOCB after the reset pulse");
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bus.read_check(ch_addr(ch, C_CMPA), 32'h0, '1, "CMPA after the reset pulse");
      bus.read_check(ch_addr(ch, C_CMPB), 32'h0, '1, "CMPB after the reset pulse");
      bus.read_check(ch_addr(ch, C_CTRL), 32'h0, '1, "channel CTRL after the reset pulse");
      bus.read_check(ch_addr(ch, C_AQ_A), 32'h0, '1, "AQ_A after the reset pulse");
      bus.read_check(ch_addr(ch, C_AQ_B), 32'h0, '1, "AQ_B after the reset pulse");
      bus.read_check(ch_addr(ch, C_DB), {6'd0, 10'(MIN_DEAD), 6'd0, 10'(MIN_DEAD)}, '1,
                     "DB_DELAY after the reset pulse");
      bus.read_check(ch_addr(ch, C_CMP_ACT), 32'h0, '1, "CMP_ACT after the reset pulse");
      // aq_a is 0 after reset, so the complementary dead band's low side
      // command is on and its delay has run out; OE 0 keeps hi and lo off.
      bus.read_check(ch_addr(ch, C_OUT_STATE), 32'h8, '1, "OUT_STATE after the reset pulse");
    end
    directed_duty_extremes();
  endtask

  // -------------------------------------------------------------------------
  // The run
  // -------------------------------------------------------------------------
  initial begin
    int seed;
    int unsigned programs;
    int unsigned ops;
    bit directed;
    bit verbose;
    std::process stimulus;
    pwm_tb_program_pkg::pwm_program prog;
    bit conditions;
    string test_name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("programs=%d", programs)) programs = 20;
    if (!$value$plusargs("ops=%d", ops)) ops = 300;
    directed = $test$plusargs("directed");
    verbose  = $test$plusargs("verbose");
    stimulus = std::process::self();
    stimulus.srandom(seed);
    $display("tb_pwm_top (%s): seed %0d, %0d programs of %0d operations%s", BENCH, seed, programs,
             ops, directed ? ", directed corners" : "");
    {cov_zero, cov_period, cov_suppress, cov_trip_cycles, cov_cbc_release} = '0;
    {cov_boundary_writes, cov_trip_in_dead_time, cov_irq, cov_soc, cov_sync_out} = '0;
    {cov_hi_on, cov_lo_on, cov_resets, cov_bad_accesses, cov_async_blank} = '0;
    {cov_lock_boundary, cov_partial_strobes, cov_write_then_read} = '0;
    foreach (gap_count[ch]) begin
      gap_count[ch] = 0;
      last_off[ch]  = -1;
    end

    bus   = new(u_bus, report);
    prog  = new(NUM_CH, MIN_DEAD);
    // Random initial state in every flop; reset from time 0, released
    // in the first half of a cycle, pins random but trips low.
    // A falling reset edge at time 1: the asynchronous reset acts before
    // the first clock edge, whatever the random initial state.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    trip_pins = '0;
    sync_pin  = 1'b0;
    u_bus.req = '0;
    fork
      bus.watchdog(WATCHDOG_CYCLES);
    join_none
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (4) @(u_bus.cb);
    bus.idle(1);

    // +test=reset_glitch: the reset pulse between two edges first, then
    // whatever else the run line asks for.
    if ($value$plusargs("test=%s", test_name)) begin
      if (test_name == "reset_glitch") begin
        $display("cycle %0d: reset pulse between two edges", cycle);
        directed_reset_glitch();
      end else begin
        report.error($sformatf("unknown +test=%s", test_name));
      end
    end

    if (directed) begin
      $display("cycle %0d: bad accesses", cycle);
      directed_bad_accesses();
      $display("cycle %0d: 0%% and 100%% duty", cycle);
      directed_duty_extremes();
      $display("cycle %0d: compare at the period", cycle);
      directed_compare_at_period();
      $display("cycle %0d: compare written in the boundary cycle", cycle);
      directed_boundary_write();
      $display("cycle %0d: dead time longer than the pulse", cycle);
      directed_dead_longer_than_pulse();
      $display("cycle %0d: dead-time clamp", cycle);
      directed_dead_clamp();
      $display("cycle %0d: trips, forces", cycle);
      directed_trips();
      $display("cycle %0d: asynchronous trip, clock stopped", cycle);
      directed_async_trip_clock_stopped();
      $display("cycle %0d: reset in operation, duty again", cycle);
      reset_in_operation();
      directed_duty_extremes();
      $display("cycle %0d: random programs", cycle);
    end
    for (int prog_idx = 0; prog_idx < programs; prog_idx++) begin
      if (prog.randomize() != 1) report.error("prog randomize failed");
      load_program(prog);
      begin
        longint unsigned start_cycle;
        int unsigned start_zero, start_trip;
        start_cycle = cycle;
        start_zero  = cov_zero;
        start_trip  = cov_trip_cycles;
        for (int op = 0; op < ops; op++) random_operation(prog);
        if (verbose) begin
          $display(
              "program %0d: %0d cycles, %0d zero events, %0d tripped, period %0d prescale %0d updown %0d, ctrl %h",
              prog_idx, cycle - start_cycle, cov_zero - start_zero, cov_trip_cycles - start_trip,
              prog.period, prog.prescale, prog.updown, model.ctrl);
        end
      end
    end
    bus.idle(50);

    $display("coverage: zero %0d, period %0d, suppress %0d, trip cycles %0d, cbc releases %0d",
             cov_zero, cov_period, cov_suppress, cov_trip_cycles, cov_cbc_release);
    $display("coverage: boundary writes %0d, trip in dead time %0d, irq %0d, soc %0d, sync_o %0d",
             cov_boundary_writes, cov_trip_in_dead_time, cov_irq, cov_soc, cov_sync_out);
    $display("coverage: hi on %0d, lo on %0d, resets %0d, bad accesses %0d, async blanking %0d",
             cov_hi_on, cov_lo_on, cov_resets, cov_bad_accesses, cov_async_blank);
    $display(
        "coverage: lock sequences %0d, partial strobes %0d, trip measurements %0d, write-then-read %0d",
        cov_lock_boundary, cov_partial_strobes, trip_measurements, cov_write_then_read);
    conditions = cov_zero > 0 && cov_period > 0 && cov_suppress > 0 && cov_trip_cycles > 0
        && cov_cbc_release > 0 && cov_boundary_writes > 0 && cov_trip_in_dead_time > 0
        && cov_irq > 0 && cov_hi_on > 0 && cov_lo_on > 0 && cov_resets > 0
        && cov_bad_accesses > 0 && trip_measurements > 0 && cov_write_then_read > 0;
    if (!directed) conditions &= cov_soc > 0 && cov_sync_out > 0 && cov_async_blank > 0;
    report.check(u_check.overlap_cycles == 0, $sformatf(
                 "%0d cycles with both sides of a pair on", u_check.overlap_cycles));
    report.check(u_check.short_dead_cycles == 0, $sformatf(
                 "%0d cycles with a side on within the minimum dead time", u_check.short_dead_cycles
                 ));
    report.check(worst_trip_clocks <= int'(REQUIRED_TRIP_CLOCKS), $sformatf(
                 "trip to pins off took %0d clocks", worst_trip_clocks));
    if (directed) begin
      report.target($sformatf(
                    "pwm outputs equal to the model: %0d of %0d cycles (make test, %s directed)",
                    compared_cycles - mismatch_cycles,
                    compared_cycles,
                    BENCH
                    ));
    end else begin
      report.target($sformatf(
                    "pwm outputs equal to the model: %0d of %0d cycles (make test, %s random)",
                    compared_cycles - mismatch_cycles,
                    compared_cycles,
                    BENCH
                    ));
    end
    $display(
        "checked %0d cycles: both on %0d, short dead time %0d; %0d trips measured; %0d changes of side, shortest gap %0d",
        u_check.checked_cycles, u_check.overlap_cycles, u_check.short_dead_cycles,
        trip_measurements, gaps_measured, shortest_gap);
    report.target($sformatf(
                  "pwm high and low side on together: %0d cycles; side on within the minimum dead time: %0d cycles (make test, %s)",
                  u_check.overlap_cycles,
                  u_check.short_dead_cycles,
                  BENCH
                  ));
    report.target($sformatf(
                  "pwm trip to outputs off (synchronized path): worst %0d clocks beyond the filter, required at most %0d (make test, %s)",
                  worst_trip_clocks,
                  REQUIRED_TRIP_CLOCKS,
                  BENCH
                  ));
    report.target($sformatf(
                  "pwm shortest both-off gap at the pins: %0d clocks, minimum dead time %0d (make test, %s)",
                  shortest_gap,
                  MIN_DEAD,
                  BENCH
                  ));
    report.check(gaps_measured > 0 && shortest_gap >= MIN_DEAD, $sformatf(
                 "shortest both-off gap %0d clocks, below the minimum dead time", shortest_gap));
    if (directed) begin
      report.check(async_stopped_ok, "asynchronous trip with the clock stopped failed");
      report.target($sformatf(
                    "pwm asynchronous trip with the clock stopped: outputs off with no edge: %s (make test, %s directed)",
                    async_stopped_ok ? "yes in 4 of 4" : "no",
                    BENCH
                    ));
    end
    report.finish($sformatf(", %0d cycles compared", compared_cycles), conditions);
  end

endmodule
