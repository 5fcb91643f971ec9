// Pin recorder for the netlist tests, bound into the top bench: a reference
// pwm with the default configuration (the one the layout flow synthesizes)
// runs on the bench's inputs, and the time, those inputs and its outputs
// are written once per cycle, shortly before the rising edge.
module pwm_pin_recorder #(
    parameter int unsigned SAMPLE_DELAY = 4,
    localparam pwm_pkg::pwm_cfg_t CFG = pwm_pkg::PWM_CFG_DEFAULT
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input cmn_pkg::reg_req_t                    reg_req_i,
    input logic              [CFG.num_trip-1:0] trip_i,
    input logic                                 sync_i
);

  cmn_pkg::reg_rsp_t                        ref_rsp;
  logic                                     ref_sync;
  logic              [      CFG.num_ch-1:0] ref_hi;
  logic              [      CFG.num_ch-1:0] ref_lo;
  logic              [pwm_pkg::NUM_SOC-1:0] ref_soc;
  logic                                     ref_irq;

  pwm u_ref (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(ref_rsp),
      .trip_i   (trip_i),
      .sync_i   (sync_i),
      .sync_o   (ref_sync),
      .pwm_hi_o (ref_hi),
      .pwm_lo_o (ref_lo),
      .soc_o    (ref_soc),
      .irq_o    (ref_irq)
  );

  int    vector_file;
  int unsigned samples = 0;
  string vector_path;

  // As for the bench's own device: the reference's assertions start after
  // the first edge, once the reset has acted on the random initial state.
  initial begin
    $assertoff(0, u_ref);
    @(posedge clk_i);
    #1;
    $asserton(0, u_ref);
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      $display("TEST FAILED: pwm_pin_recorder needs +vectors=<file>");
      $fatal(1, "no vector file");
    end
    vector_file = $fopen(vector_path, "w");
    if (vector_file == 0) begin
      $display("TEST FAILED: pwm_pin_recorder cannot write %s", vector_path);
      $fatal(1, "vector file");
    end
  end

  // The top bench changes its inputs in the first half of a cycle (one to
  // four units after the rising edge); the sample sees them and the outputs
  // settled, the asynchronous trip gate included.
  always @(negedge clk_i) begin
    #(SAMPLE_DELAY);
    samples++;
    $fwrite(vector_file, "%0t %b %h %b %b %h %b %b %b %b %b\n", $time, rst_ni, reg_req_i, trip_i,
            sync_i, ref_rsp, ref_sync, ref_hi, ref_lo, ref_soc, ref_irq);
  end

  // The last line tells the replay that the file is whole.
  final begin
    $fwrite(vector_file, "end %0d\n", samples);
    $fclose(vector_file);
  end

endmodule
