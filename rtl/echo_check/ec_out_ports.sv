// echo-check output ports: eight 16-bit registers held in three copies. The
// bitwise majority of the copies drives out_o directly and every copy
// reloads the voted value, so a single upset is masked and repaired.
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

  ec_pkg::out_vec_t [NUM_COPIES-1:0] copy_q;
  ec_pkg::out_vec_t voted;
  ec_pkg::out_vec_t copy_d;
  logic [ec_pkg::NOUT-1:0] port_we;

  // Bitwise two-of-three majority: the only logic between the copies and
  // the pins, so a single upset in one copy never reaches a pin.
  assign voted = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);

  // Next value, shared by all copies: safe over a checked write over hold.
  // The port select is decoded per port so each port sees a two-level mux.
  always_comb begin
    for (int unsigned k = 0; k < ec_pkg::NOUT; k++) begin
      port_we[k] = we_i && (idx_i == ec_pkg::OUT_IDX_W'(k));
      if (safe_i) begin
        copy_d[k] = SAFE_OUT[k];
      end else if (port_we[k]) begin
        copy_d[k] = data_i;
      end else begin
        copy_d[k] = voted[k];
      end
    end
  end

  // Reset drives the pins safe asynchronously through every copy. The three
  // copies share their next value, so synthesis would merge them as
  // equivalent flops; keep preserves all three.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_COPIES; c++) begin
        copy_q[c] <= SAFE_OUT;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_COPIES; c++) begin
        copy_q[c] <= copy_d;
      end
    end
  end

  assign out_o = voted;

`ifndef SYNTHESIS
  // verilog_format: off
  // The cycle after safe_i the pins show SAFE_OUT.
  a_safe_reaches_pins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    safe_i |=> out_o == SAFE_OUT)
  else $error("ec_out_ports: out_o not SAFE_OUT after safe_i");

  // A checked write reaches its port the next cycle and no other port moves.
  a_write_reaches_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    we_i && !safe_i
    |=> out_o[$past(idx_i)] == $past(data_i))
  else $error("ec_out_ports: checked write did not reach its port");

  for (genvar k = 0; k < ec_pkg::NOUT; k++) begin : gen_port_check
    a_port_holds :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !safe_i && !port_we[k]
      |=> $stable(out_o[k]))
    else $error("ec_out_ports: out_o[%0d] moved without a write", k);
  end

  // A copy bit that differs from the vote (an upset) is repaired at the
  // next edge: no bit of a copy differs from the vote at two edges in a
  // row. Checked per bit, so a second upset elsewhere in the next cycle
  // is not mistaken for a missing repair.
  for (genvar c = 0; c < NUM_COPIES; c++) begin : gen_copy_check
    a_copy_repaired :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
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
