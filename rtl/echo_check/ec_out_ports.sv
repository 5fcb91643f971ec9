// echo-check output ports: eight 16-bit registers held in three copies, each
// fed by its own commit register, so the checker's compare ends at a few
// flops and the pins move in the cycle after the commit. The bitwise
// majority of the copies drives out_o and every copy reloads the voted
// value, so a single upset in a copy or a commit register is masked.
module ec_out_ports #(
    parameter ec_pkg::ec_cfg_t CFG = ec_pkg::EC_CFG_DEFAULT
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     we_i,
    input  logic             [ec_pkg::OUT_IDX_W-1:0] idx_i,
    input  ec_pkg::data_t                            data_i,
    input  logic                                     safe_i,
    output ec_pkg::out_vec_t                         out_o
);

  localparam int unsigned NUM_COPIES = 3;
  localparam ec_pkg::out_vec_t SAFE_OUT = CFG.safe_out;

  // One cycle's request to the ports: safe, or a checked write.
  typedef struct packed {
    logic                         safe;
    logic                         we;
    logic [ec_pkg::OUT_IDX_W-1:0] idx;
    ec_pkg::data_t                data;
  } commit_t;

  // Out of reset the commit registers ask for SAFE_OUT, the value the
  // copies already hold.
  localparam commit_t COMMIT_RESET = '{safe: 1'b1, we: 1'b0, idx: '0, data: '0};

  commit_t                           commit_d;
  commit_t          [NUM_COPIES-1:0] commit_q;
  ec_pkg::out_vec_t [NUM_COPIES-1:0] copy_q;
  ec_pkg::out_vec_t [NUM_COPIES-1:0] copy_d;
  ec_pkg::out_vec_t                  voted;

  // Bitwise two-of-three majority: the only logic between the copies and
  // the pins, so a single upset in one copy never reaches a pin.
  assign voted = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);

  assign commit_d = '{safe: safe_i, we: we_i, idx: idx_i, data: data_i};

  // Commit stage: every copy takes the request into a register of its own,
  // so an upset in one commit register reaches one copy only and is
  // outvoted. The three registers share their input, so synthesis would
  // merge them as equivalent flops; keep preserves all three.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_COPIES; c++) begin
        commit_q[c] <= COMMIT_RESET;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_COPIES; c++) begin
        commit_q[c] <= commit_d;
      end
    end
  end

  // Next value of each copy from its own commit register: safe over a
  // checked write over the voted value (which repairs an upset copy).
  always_comb begin
    for (int unsigned c = 0; c < NUM_COPIES; c++) begin
      for (int unsigned k = 0; k < ec_pkg::NOUT; k++) begin
        if (commit_q[c].safe) begin
          copy_d[c][k] = SAFE_OUT[k];
        end else if (commit_q[c].we && (commit_q[c].idx == ec_pkg::OUT_IDX_W'(k))) begin
          copy_d[c][k] = commit_q[c].data;
        end else begin
          copy_d[c][k] = voted[k];
        end
      end
    end
  end

  // Reset drives the pins safe asynchronously through every copy; keep
  // preserves the three copies, which synthesis could otherwise merge.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_COPIES; c++) begin
        copy_q[c] <= SAFE_OUT;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_COPIES; c++) begin
        copy_q[c] <= copy_d[c];
      end
    end
  end

  assign out_o = voted;

`ifndef SYNTHESIS
  logic [ec_pkg::NOUT-1:0] port_we;

  // Set by the first reset: before it the commit registers hold their
  // initial values, which may differ per copy for two edges.
  bit                      reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < ec_pkg::NOUT; k++) begin
      port_we[k] = we_i && (idx_i == ec_pkg::OUT_IDX_W'(k));
    end
  end

  // verilog_format: off
  // Two cycles after safe_i (commit, then copies) the pins show SAFE_OUT.
  a_safe_reaches_pins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    safe_i |=> ##1 out_o == SAFE_OUT)
  else $error("ec_out_ports: out_o not SAFE_OUT two cycles after safe_i");

  // A checked write reaches its port two cycles later.
  a_write_reaches_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    we_i && !safe_i
    |=> ##1 out_o[$past(idx_i, 2)] == $past(data_i, 2))
  else $error("ec_out_ports: checked write did not reach its port");

  // A port moves only two cycles after a write to it or a safe request.
  for (genvar k = 0; k < ec_pkg::NOUT; k++) begin : gen_port_check
    a_port_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !safe_i && !port_we[k]
      |=> ##1 $stable(out_o[k]))
    else $error("ec_out_ports: out_o[%0d] moved without a write", k);
  end

  // A copy bit that differs from the vote (an upset) is repaired at the
  // next edge: no bit of a copy differs from the vote at two edges in a
  // row. Checked per bit, so a second upset elsewhere in the next cycle
  // is not mistaken for a missing repair.
  for (genvar c = 0; c < NUM_COPIES; c++) begin : gen_copy_check
    a_copy_repaired :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
      (copy_q[c] != voted) |=> ((copy_q[c] ^ voted) & $past(copy_q[c] ^ voted)) == '0)
    else $error("ec_out_ports: copy %0d not repaired within one cycle", c);
  end
  // verilog_format: on

  // Reset holds the pins safe at every edge it covers.
  a_reset_safe :
  assert property (@(posedge clk_i) !rst_ni |-> out_o == SAFE_OUT)
  else $error("ec_out_ports: out_o not SAFE_OUT during reset");
`endif

endmodule
