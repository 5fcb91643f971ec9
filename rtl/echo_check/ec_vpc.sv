// echo-check virtual PC, restated: the PC of the next instruction to retire.
// Counts the valid slots in flight instead of finding the first empty level,
// so drain bubbles between valid slots do not disturb it.
module ec_vpc (
    input  ec_pkg::pc_t pc_i,
    input  logic        br_taken_i,
    input  ec_pkg::pc_t br_target_i,
    input  logic        valid_p3_i,
    input  logic        valid_p2_i,
    input  logic        valid_rt_i,
    output ec_pkg::pc_t vpc_o
);

  // At most three valid slots are in flight.
  localparam int unsigned IN_FLIGHT_W = 2;

  logic [IN_FLIGHT_W-1:0] in_flight;
  ec_pkg::pc_t pc_back;

  // pc advances only when a valid slot leaves EX and a redirect squashes
  // every younger slot, so the valid slots sit at consecutive PCs ending at
  // pc - 1 whatever the bubbles between them.
  assign in_flight = IN_FLIGHT_W'(valid_p3_i) + IN_FLIGHT_W'(valid_p2_i) + IN_FLIGHT_W'(valid_rt_i);
  assign pc_back = pc_i - ec_pkg::pc_t'(in_flight);
  assign vpc_o = br_taken_i ? br_target_i : pc_back;

`ifndef SYNTHESIS
  // Combinational unit: deferred immediate assertions on settled inputs.
  always_comb begin
    a_empty_pipe_gives_pc :
    assert final (br_taken_i || valid_p3_i || valid_p2_i || valid_rt_i || (vpc_o == pc_i))
    else $error("ec_vpc: empty pipe does not give pc");
    a_full_pipe_gives_pc_minus_3 :
    assert final (br_taken_i || !(valid_p3_i && valid_p2_i && valid_rt_i)
                  || (vpc_o == pc_i - ec_pkg::pc_t'(3)))
    else $error("ec_vpc: full pipe does not give pc - 3");
  end
`endif

endmodule
