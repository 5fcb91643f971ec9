// Pin recorder for the netlist tests, bound into the top bench: a reference
// qei with the default configuration (the one the layout flow synthesizes)
// runs on the bench's inputs, and the time, those inputs and its outputs
// are written once per cycle, shortly before the rising edge.
module qei_pin_recorder #(
    parameter int unsigned SAMPLE_DELAY = 4
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic              [2:0] enc_i,     // raw {Z, B, A}
    input cmn_pkg::reg_req_t       reg_req_i
);

  cmn_pkg::reg_rsp_t ref_rsp;
  logic              ref_irq;
  logic              ref_cmp;

  qei u_ref (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enc_a_i  (enc_i[0]),
      .enc_b_i  (enc_i[1]),
      .enc_z_i  (enc_i[2]),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(ref_rsp),
      .irq_o    (ref_irq),
      .cmp_o    (ref_cmp)
  );

  int    vector_file;
  int unsigned samples = 0;
  string vector_path;

  // As for the bench's own device: from random initial state the first
  // edge applies the reset, so the reference's assertions start after it.
  initial begin
    $assertoff(0, u_ref);
    @(posedge clk_i);
    #1;
    $asserton(0, u_ref);
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      $display("TEST FAILED: qei_pin_recorder needs +vectors=<file>");
      $fatal(1, "no vector file");
    end
    vector_file = $fopen(vector_path, "w");
    if (vector_file == 0) begin
      $display("TEST FAILED: qei_pin_recorder cannot write %s", vector_path);
      $fatal(1, "vector file");
    end
  end

  // The top bench changes its inputs one to three units after the rising
  // edge; the sample sees them and the outputs settled.
  always @(negedge clk_i) begin
    #(SAMPLE_DELAY);
    samples++;
    $fwrite(vector_file, "%0t %b %b %h %h %b %b\n", $time, rst_ni, enc_i, reg_req_i, ref_rsp,
            ref_irq, ref_cmp);
  end

  // The last line tells the replay that the file is whole.
  final begin
    $fwrite(vector_file, "end %0d\n", samples);
    $fclose(vector_file);
  end

endmodule
