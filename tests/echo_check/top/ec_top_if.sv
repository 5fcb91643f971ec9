// Pins of echo_check and the pipeline's retire slot, as the top-level bench
// drives and samples them.
interface ec_top_if;
  logic                 clk;
  logic                 rst_ni;
  ec_pkg::prog_req_t    prog_req;
  logic                 prog_err;
  ec_pkg::cfg_req_t     cfg_req;
  logic                 cfg_ack;
  ec_pkg::in_vec_t      in_vec;
  ec_pkg::out_vec_t     out_vec;
  logic                 fault;
  ec_pkg::fault_cause_t fault_cause;
  // Retire slot of ec_pipe, read through the hierarchy (a monitor only).
  ec_pkg::retire_t      retire;
endinterface
