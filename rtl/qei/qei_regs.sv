// Register bus slave of qei: address decode, the control registers, sticky
// status with write-one-to-clear, interrupt, read mux and the registered
// response; error on an unmapped address, a read-only register or a
// reserved decoder mode.
module qei_regs #(
    parameter qei_pkg::qei_cfg_t CFG = qei_pkg::QEI_CFG_DEFAULT,
    parameter type reg_req_t = qei_pkg::reg_req_t,
    parameter type reg_rsp_t = qei_pkg::reg_rsp_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  reg_req_t                  reg_req_i,
    output reg_rsp_t                  reg_rsp_o,
    // Events of this cycle, one per STATUS bit.
    input  qei_pkg::status_t          events_i,
    // Read-only values.
    input  qei_pkg::pos_t             pos_i,
    input  qei_pkg::pos_t             cmp_i,
    input  qei_pkg::pos_t             shadow_i,
    input  qei_pkg::pos_t             idx_pos_i,
    input  qei_pkg::reg_t             idx_info_i,
    input  qei_pkg::pos_t             ut_pos_i,
    input  qei_pkg::reg_t             ut_delta_i,
    input  qei_pkg::reg_t             cap_i,
    input  qei_pkg::reg_t             state_i,
    // Control registers.
    output qei_pkg::ctrl_t            ctrl_o,
    output qei_pkg::filt_t            filt_o,
    output qei_pkg::pos_t             max_o,
    output qei_pkg::cmp_pw_t          cmp_pw_o,
    output logic               [31:0] ut_period_o,
    output qei_pkg::cap_ctrl_t        cap_ctrl_o,
    // Write strobes with the merged data.
    output logic                      load_o,
    output qei_pkg::pos_t             load_value_o,
    output logic                      shadow_write_o,
    output qei_pkg::pos_t             shadow_value_o,
    output logic                      arm_o,
    output logic                      irq_o
);

  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_W = cmn_pkg::BUS_ADDR_W - WORD_LSB;
  typedef logic [WORD_W-1:0] word_t;

  // Fields that exist in each register; reserved bits read 0.
  localparam qei_pkg::reg_t CTRL_MASK = 32'h0001_FFFF;
  localparam qei_pkg::reg_t FILT_MASK = 32'h0000_0FFF;
  localparam qei_pkg::reg_t STATUS_MASK = 32'h0000_03FF;
  localparam qei_pkg::reg_t CAP_CTRL_MASK = 32'h0000_0F07;
  localparam qei_pkg::depth_t DEPTH_FLOOR = qei_pkg::depth_t'(CFG.filt_depth_min - 5'd1);

  localparam qei_pkg::filt_t FILT_RESET = '{
      reserved: '0,
      depth: qei_pkg::depth_t'(CFG.filt_depth_reset - 5'd1),
      presc: CFG.filt_presc_reset
  };

  function automatic word_t word_of(qei_pkg::reg_addr_t addr);
    return word_t'(addr >> WORD_LSB);
  endfunction

  qei_pkg::ctrl_t            ctrl_q;
  qei_pkg::filt_t            filt_q;
  qei_pkg::status_t          status_q;
  qei_pkg::status_t          irq_en_q;
  qei_pkg::pos_t             max_q;
  qei_pkg::cmp_pw_t          cmp_pw_q;
  logic               [31:0] ut_period_q;
  qei_pkg::cap_ctrl_t        cap_ctrl_q;
  logic                      irq_q;
  logic                      rsp_valid_q;
  qei_pkg::reg_t             rsp_rdata_q;
  logic                      rsp_error_q;

  word_t                     word;
  logic                      is_read;
  logic                      is_write;
  logic                      mapped;
  logic                      read_only;
  qei_pkg::reg_t             read_value;
  qei_pkg::reg_t             strobe_mask;
  qei_pkg::ctrl_t            ctrl_merged;
  qei_pkg::filt_t            filt_merged;
  logic                      mode_refused;
  logic                      error;
  logic                      write_ok;
  logic                      any_strobe;
  qei_pkg::status_t          status_clear;

  assign word = word_of(reg_req_i.addr);
  assign is_read = reg_req_i.valid && !reg_req_i.write;
  assign is_write = reg_req_i.valid && reg_req_i.write;

  // Decode and read mux in one case: every mapped offset has its value here.
  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b0;
    read_value = '0;
    case (word)
      word_of(qei_pkg::REG_CTRL):       read_value = ctrl_q;
      word_of(qei_pkg::REG_FILT):       read_value = filt_q;
      word_of(qei_pkg::REG_CMD):        read_value = '0;
      word_of(qei_pkg::REG_STATUS):     read_value = qei_pkg::reg_t'(status_q);
      word_of(qei_pkg::REG_IRQ_EN):     read_value = qei_pkg::reg_t'(irq_en_q);
      word_of(qei_pkg::REG_POS):        read_value = pos_i;
      word_of(qei_pkg::REG_MAX):        read_value = max_q;
      word_of(qei_pkg::REG_CMP_SHADOW): read_value = shadow_i;
      word_of(qei_pkg::REG_CMP_PW):     read_value = qei_pkg::reg_t'(cmp_pw_q);
      word_of(qei_pkg::REG_UT_PERIOD):  read_value = ut_period_q;
      word_of(qei_pkg::REG_CAP_CTRL):   read_value = cap_ctrl_q;
      word_of(
          qei_pkg::REG_CMP
      ): begin
        read_only  = 1'b1;
        read_value = cmp_i;
      end
      word_of(
          qei_pkg::REG_IDX_POS
      ): begin
        read_only  = 1'b1;
        read_value = idx_pos_i;
      end
      word_of(
          qei_pkg::REG_IDX_INFO
      ): begin
        read_only  = 1'b1;
        read_value = idx_info_i;
      end
      word_of(
          qei_pkg::REG_UT_POS
      ): begin
        read_only  = 1'b1;
        read_value = ut_pos_i;
      end
      word_of(
          qei_pkg::REG_UT_DELTA
      ): begin
        read_only  = 1'b1;
        read_value = ut_delta_i;
      end
      word_of(
          qei_pkg::REG_CAP
      ): begin
        read_only  = 1'b1;
        read_value = cap_i;
      end
      word_of(
          qei_pkg::REG_STATE
      ): begin
        read_only  = 1'b1;
        read_value = state_i;
      end
      word_of(
          qei_pkg::REG_ID
      ): begin
        read_only  = 1'b1;
        read_value = qei_pkg::QEI_ID;
      end
      default: begin
        mapped = 1'b0;
      end
    endcase
  end

  // Byte lanes of the write as a bit mask, for the W1C and command bits.
  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < cmn_pkg::BUS_STRB_W; byte_idx++) begin
      strobe_mask[byte_idx*8+:8] = {8{reg_req_i.wstrb[byte_idx]}};
    end
  end

  assign ctrl_merged = cmn_pkg::apply_strobes(ctrl_q, reg_req_i.wdata, reg_req_i.wstrb) & CTRL_MASK;
  assign filt_merged = cmn_pkg::apply_strobes(filt_q, reg_req_i.wdata, reg_req_i.wstrb) & FILT_MASK;
  assign mode_refused = (word == word_of(
      qei_pkg::REG_CTRL
  )) && !qei_pkg::mode_valid(
      ctrl_merged.mode
  );
  assign error = reg_req_i.valid && (!mapped || (reg_req_i.write && (read_only || mode_refused)));
  assign write_ok = is_write && !error;
  assign status_clear = (write_ok && word == word_of(
      qei_pkg::REG_STATUS
  )) ? qei_pkg::status_t'(reg_req_i.wdata & strobe_mask & STATUS_MASK) : '0;

  // A write with no byte enabled writes nothing, so it has no side effect.
  assign any_strobe = |reg_req_i.wstrb;
  assign load_o = write_ok && any_strobe && (word == word_of(qei_pkg::REG_POS));
  assign load_value_o = cmn_pkg::apply_strobes(pos_i, reg_req_i.wdata, reg_req_i.wstrb);
  assign shadow_write_o = write_ok && any_strobe && (word == word_of(qei_pkg::REG_CMP_SHADOW));
  assign shadow_value_o = cmn_pkg::apply_strobes(shadow_i, reg_req_i.wdata, reg_req_i.wstrb);
  assign arm_o = write_ok && (word == word_of(
      qei_pkg::REG_CMD
  )) && reg_req_i.wdata[0] && reg_req_i.wstrb[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q      <= '0;
      filt_q      <= FILT_RESET;
      irq_en_q    <= '0;
      max_q       <= CFG.max_reset;
      cmp_pw_q    <= '0;
      ut_period_q <= CFG.ut_period_reset;
      cap_ctrl_q  <= '0;
    end else if (write_ok) begin
      case (word)
        word_of(qei_pkg::REG_CTRL): ctrl_q <= ctrl_merged;
        // The depth floor is a safety setting: a lower depth is clamped.
        word_of(
            qei_pkg::REG_FILT
        ): begin
          filt_q.presc <= filt_merged.presc;
          filt_q.depth <= (filt_merged.depth < DEPTH_FLOOR) ? DEPTH_FLOOR : filt_merged.depth;
        end
        word_of(
            qei_pkg::REG_IRQ_EN
        ):
        irq_en_q <= qei_pkg::status_t'(cmn_pkg::apply_strobes(
            qei_pkg::reg_t'(irq_en_q), reg_req_i.wdata, reg_req_i.wstrb
        ));
        word_of(
            qei_pkg::REG_MAX
        ):
        max_q <= cmn_pkg::apply_strobes(max_q, reg_req_i.wdata, reg_req_i.wstrb);
        word_of(
            qei_pkg::REG_CMP_PW
        ):
        cmp_pw_q <= qei_pkg::cmp_pw_t'(cmn_pkg::apply_strobes(
            qei_pkg::reg_t'(cmp_pw_q), reg_req_i.wdata, reg_req_i.wstrb
        ));
        word_of(
            qei_pkg::REG_UT_PERIOD
        ):
        ut_period_q <= cmn_pkg::apply_strobes(ut_period_q, reg_req_i.wdata, reg_req_i.wstrb);
        word_of(
            qei_pkg::REG_CAP_CTRL
        ):
        cap_ctrl_q <= cmn_pkg::apply_strobes(
            cap_ctrl_q, reg_req_i.wdata, reg_req_i.wstrb
        ) & CAP_CTRL_MASK;
        default: begin
          // POS, CMP_SHADOW and CMD act through their strobes; STATUS below.
        end
      endcase
    end
  end

  // An event wins over a write-one-to-clear of its bit in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clear) | events_i;
      irq_q    <= |(status_q & irq_en_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
      rsp_error_q <= 1'b0;
    end else begin
      rsp_valid_q <= reg_req_i.valid;
      rsp_rdata_q <= (is_read && !error) ? read_value : '0;
      rsp_error_q <= error;
    end
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.valid = rsp_valid_q;
    reg_rsp_o.rdata = rsp_rdata_q;
    reg_rsp_o.error = rsp_error_q;
  end

  assign ctrl_o      = ctrl_q;
  assign filt_o      = filt_q;
  assign max_o       = max_q;
  assign cmp_pw_o    = cmp_pw_q;
  assign ut_period_o = ut_period_q;
  assign cap_ctrl_o  = cap_ctrl_q;
  assign irq_o       = irq_q;

`ifndef SYNTHESIS
  initial begin
    a_depth_floor_range :
    assert (32'(CFG.filt_depth_min) >= qei_pkg::FILT_DEPTH_MIN &&
            32'(CFG.filt_depth_min) <= qei_pkg::FILT_DEPTH_MAX)
    else $fatal(1, "qei_regs: CFG.filt_depth_min must be 2 to 16");
    a_depth_reset_range :
    assert (CFG.filt_depth_reset >= CFG.filt_depth_min &&
            32'(CFG.filt_depth_reset) <= qei_pkg::FILT_DEPTH_MAX)
    else $fatal(1, "qei_regs: CFG.filt_depth_reset must be filt_depth_min to 16");
  end

  // Every request is answered in the next cycle, and only requests are.
  a_response_follows_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_i.valid |=> reg_rsp_o.valid)
  else $error("qei_regs: request without a response");

  a_no_spurious_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !reg_req_i.valid |=> !reg_rsp_o.valid)
  else $error("qei_regs: response without a request");

  a_error_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.error |-> reg_rsp_o.rdata == '0)
  else $error("qei_regs: data returned with an error");

  a_depth_not_below_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) filt_q.depth >= DEPTH_FLOOR)
  else $error("qei_regs: filter depth below the configured floor");

  a_mode_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qei_pkg::mode_valid(ctrl_q.mode))
  else $error("qei_regs: reserved decoder mode stored");

  a_reserved_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctrl_q.reserved == '0 && filt_q.reserved == '0 &&
                   cap_ctrl_q.reserved_hi == '0 && cap_ctrl_q.reserved_lo == '0)
  else $error("qei_regs: reserved bits stored");
`endif

endmodule
