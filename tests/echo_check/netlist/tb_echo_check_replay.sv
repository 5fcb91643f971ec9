// Netlist test: replays the pins recorded in a passing top-bench run on the flow's
// synthesized netlist (echo_check_gl) at the recorded times and compares
// every output in every cycle after the first edge in reset.
module tb_echo_check_replay;

  // The top bench's clock: rising edges at 5, 15, 25 ...; the recorder
  // samples one unit before each, and the inputs are applied two units
  // before the sample, after any change the bench makes in that cycle.
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_BEFORE = 2;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned MIN_VECTORS = 1000;
  localparam int unsigned FIELDS_PER_LINE = 10;

  logic clk = 1'b0;
  logic rst_n;
  logic [39:0] prog_req;
  logic [8:0] cfg_req;
  logic [127:0] in_vec;
  logic prog_err;
  logic cfg_ack;
  logic [127:0] out_vec;
  logic fault;
  logic [3:0] fault_cause;

  echo_check_gl dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .prog_req_i   (prog_req),
      .prog_err_o   (prog_err),
      .cfg_req_i    (cfg_req),
      .cfg_ack_o    (cfg_ack),
      .in_i         (in_vec),
      .out_o        (out_vec),
      .fault_o      (fault),
      .fault_cause_o(fault_cause)
  );

  always #HALF_PERIOD clk = !clk;

  // One recorded cycle: sample time, the inputs and the outputs of the RTL run.
  longint unsigned sample_time;
  logic want_rst_n;
  logic [39:0] want_prog_req;
  logic [8:0] want_cfg_req;
  logic [127:0] want_in_vec;
  logic want_prog_err;
  logic want_cfg_ack;
  logic [127:0] want_out_vec;
  logic want_fault;
  logic [3:0] want_fault_cause;

  int unsigned vectors;
  int unsigned compared;
  int unsigned errors;
  int unsigned reset_cycles;
  bit reset_seen;

  function automatic void check(string name, logic [127:0] got, logic [127:0] want);
    compared++;
    if (got !== want) begin
      errors++;
      if (errors <= MAX_REPORTS) begin
        $display("ERROR cycle %0d t=%0t: %s is %h, the RTL run had %h", vectors, $time, name, got,
                 want);
      end
    end
  endfunction

  initial begin
    int    vector_file;
    int    fields;
    string vector_path;
    vectors = 0;
    compared = 0;
    errors = 0;
    reset_cycles = 0;
    reset_seen = 1'b0;
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      $display("TEST FAILED: +vectors=<file> missing");
      $finish;
    end
    vector_file = $fopen(vector_path, "r");
    if (vector_file == 0) begin
      $display("TEST FAILED: cannot read %s", vector_path);
      $finish;
    end
    rst_n = 1'b1;
    prog_req = '0;
    cfg_req = '0;
    in_vec = '0;
    forever begin
      fields = $fscanf(
          vector_file,
          "%d %b %h %h %h %b %b %h %b %h\n",
          sample_time,
          want_rst_n,
          want_prog_req,
          want_cfg_req,
          want_in_vec,
          want_prog_err,
          want_cfg_ack,
          want_out_vec,
          want_fault,
          want_fault_cause
      );
      if (fields != FIELDS_PER_LINE) break;
      if (sample_time < longint'($time) + DRIVE_BEFORE) begin
        $display("TEST FAILED: vector at t=%0d is out of order", sample_time);
        $finish;
      end
      vectors++;
      #(sample_time - longint'($time) - DRIVE_BEFORE);
      rst_n = want_rst_n;
      prog_req = want_prog_req;
      cfg_req = want_cfg_req;
      in_vec = want_in_vec;
      #DRIVE_BEFORE;
      // Compared only once an edge has seen reset, so that neither run's
      // initial state is judged.
      if (reset_seen) begin
        check("out_o", out_vec, want_out_vec);
        check("fault_o", 128'(fault), 128'(want_fault));
        check("fault_cause_o", 128'(fault_cause), 128'(want_fault_cause));
        check("cfg_ack_o", 128'(cfg_ack), 128'(want_cfg_ack));
        check("prog_err_o", 128'(prog_err), 128'(want_prog_err));
      end
      if (!want_rst_n) begin
        reset_seen = 1'b1;
        reset_cycles++;
      end
    end
    $fclose(vector_file);
    $display("replay: %0d cycles, %0d in reset, %0d pin compares, %0d differences", vectors,
             reset_cycles, compared, errors);
    if (vectors < MIN_VECTORS || reset_cycles == 0 || errors != 0) begin
      $display("TEST FAILED: netlist replay (%0d cycles, %0d differences)", vectors, errors);
    end else begin
      $display("TEST PASSED: netlist replay");
    end
    $finish;
  end

endmodule
