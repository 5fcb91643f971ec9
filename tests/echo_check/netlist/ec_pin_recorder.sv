// Pin recorder for the netlist tests, bound into the top bench: a reference
// echo_check with the default configuration (the one the layout flow
// synthesizes) runs on the bench's inputs, and the time, those inputs and
// its outputs are written once per cycle, shortly before the rising edge.
module ec_pin_recorder #(
    parameter int unsigned SAMPLE_DELAY = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input ec_pkg::prog_req_t prog_req_i,
    input ec_pkg::cfg_req_t  cfg_req_i,
    input ec_pkg::in_vec_t   in_i
);

  logic                 ref_prog_err;
  logic                 ref_cfg_ack;
  ec_pkg::out_vec_t     ref_out;
  logic                 ref_fault;
  ec_pkg::fault_cause_t ref_fault_cause;

  echo_check u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .prog_req_i   (prog_req_i),
      .prog_err_o   (ref_prog_err),
      .cfg_req_i    (cfg_req_i),
      .cfg_ack_o    (ref_cfg_ack),
      .in_i         (in_i),
      .out_o        (ref_out),
      .fault_o      (ref_fault),
      .fault_cause_o(ref_fault_cause)
  );

  int    vector_file;
  string vector_path;

  // As for the bench's own device: from random initial state the first
  // edge may apply the reset, so the reference's assertions start after it.
  initial begin
    $assertoff(0, u_ref);
    @(posedge clk_i);
    #1;
    $asserton(0, u_ref);
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      $display("TEST FAILED: ec_pin_recorder needs +vectors=<file>");
      $fatal(1, "no vector file");
    end
    vector_file = $fopen(vector_path, "w");
    if (vector_file == 0) begin
      $display("TEST FAILED: ec_pin_recorder cannot write %s", vector_path);
      $fatal(1, "vector file");
    end
  end

  // The top bench drives its inputs at the falling edge or up to two units
  // after it; the sample sees them and the outputs settled.
  always @(negedge clk_i) begin
    #(SAMPLE_DELAY);
    $fwrite(vector_file, "%0t %b %h %h %h %b %b %h %b %h\n", $time, rst_ni, prog_req_i, cfg_req_i,
            in_i, ref_prog_err, ref_cfg_ack, ref_out, ref_fault, ref_fault_cause);
  end

  final $fclose(vector_file);

endmodule
