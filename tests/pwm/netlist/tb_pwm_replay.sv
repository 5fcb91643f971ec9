// Netlist test: replays the pins recorded in a passing top-bench run on the
// flow's synthesized netlist (pwm_gl) at the recorded times and compares
// every output in every cycle after the first edge in reset. The trip pins
// are replayed with the rest, so the asynchronous gate's effect on the
// outputs is in every sample.
module tb_pwm_replay;

  // The top bench's clock: rising edges at 5, 15, 25 ...; the recorder
  // samples one unit before each, and the inputs are applied two units
  // before the sample, after any change the bench makes in that cycle.
  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_BEFORE = 2;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned MIN_VECTORS = 1000;
  localparam int unsigned FIELDS_PER_LINE = 11;
  localparam int unsigned NUM_CH = 3;
  localparam int unsigned NUM_TRIP = 2;
  localparam int unsigned NUM_SOC = 2;
  localparam int unsigned REQ_W = $bits(cmn_pkg::reg_req_t);
  localparam int unsigned RSP_W = $bits(cmn_pkg::reg_rsp_t);

  logic clk = 1'b0;
  logic rst_n;
  logic [REQ_W-1:0] reg_req;
  logic [NUM_TRIP-1:0] trip;
  logic sync_in;
  logic [RSP_W-1:0] reg_rsp;
  logic sync_out;
  logic [NUM_CH-1:0] pwm_hi;
  logic [NUM_CH-1:0] pwm_lo;
  logic [NUM_SOC-1:0] soc;
  logic irq;

  pwm_gl dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp),
      .trip_i   (trip),
      .sync_i   (sync_in),
      .sync_o   (sync_out),
      .pwm_hi_o (pwm_hi),
      .pwm_lo_o (pwm_lo),
      .soc_o    (soc),
      .irq_o    (irq)
  );

  always #HALF_PERIOD clk = !clk;

  // One recorded cycle: sample time, the inputs and the outputs of the RTL run.
  longint unsigned sample_time;
  logic want_rst_n;
  logic [REQ_W-1:0] want_reg_req;
  logic [NUM_TRIP-1:0] want_trip;
  logic want_sync_in;
  logic [RSP_W-1:0] want_reg_rsp;
  logic want_sync_out;
  logic [NUM_CH-1:0] want_pwm_hi;
  logic [NUM_CH-1:0] want_pwm_lo;
  logic [NUM_SOC-1:0] want_soc;
  logic want_irq;

  int unsigned vectors;
  int unsigned compared;
  int unsigned errors;
  int unsigned reset_cycles;
  bit reset_seen;
  bit bad_line;
  bit end_seen;
  int unsigned recorded;

  function automatic void check(string name, logic [63:0] got, logic [63:0] want);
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
    string line;
    string vector_path;
    vectors = 0;
    compared = 0;
    errors = 0;
    reset_cycles = 0;
    reset_seen = 1'b0;
    bad_line = 1'b0;
    end_seen = 1'b0;
    recorded = 0;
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
    reg_req = '0;
    trip = '0;
    sync_in = 1'b0;
    // One line a cycle; the recorder's last line, end <cycles>, says the
    // file is whole.
    while ($fgets(
        line, vector_file
    ) != 0) begin
      if ($sscanf(line, "end %d", recorded) == 1) begin
        end_seen = 1'b1;
        break;
      end
      fields = $sscanf(
          line,
          "%d %b %h %b %b %h %b %b %b %b %b\n",
          sample_time,
          want_rst_n,
          want_reg_req,
          want_trip,
          want_sync_in,
          want_reg_rsp,
          want_sync_out,
          want_pwm_hi,
          want_pwm_lo,
          want_soc,
          want_irq
      );
      if (fields != FIELDS_PER_LINE) begin
        bad_line = 1'b1;
        break;
      end
      if (sample_time < longint'($time) + DRIVE_BEFORE) begin
        $display("TEST FAILED: vector at t=%0d is out of order", sample_time);
        $finish;
      end
      vectors++;
      #(sample_time - longint'($time) - DRIVE_BEFORE);
      rst_n = want_rst_n;
      reg_req = want_reg_req;
      trip = want_trip;
      sync_in = want_sync_in;
      #DRIVE_BEFORE;
      // Compared only once an edge has seen reset, so that neither run's
      // initial state is judged.
      if (reset_seen) begin
        check("reg_rsp_o", 64'(reg_rsp), 64'(want_reg_rsp));
        check("sync_o", 64'(sync_out), 64'(want_sync_out));
        check("pwm_hi_o", 64'(pwm_hi), 64'(want_pwm_hi));
        check("pwm_lo_o", 64'(pwm_lo), 64'(want_pwm_lo));
        check("soc_o", 64'(soc), 64'(want_soc));
        check("irq_o", 64'(irq), 64'(want_irq));
      end
      if (!want_rst_n) begin
        reset_seen = 1'b1;
        reset_cycles++;
      end
    end
    $fclose(vector_file);
    $display("replay: %0d cycles, %0d in reset, %0d pin compares, %0d differences", vectors,
             reset_cycles, compared, errors);
    if (bad_line) $display("ERROR: %s: line %0d is not a vector", vector_path, vectors + 1);
    if (!end_seen || recorded != vectors) begin
      $display("ERROR: %s is not whole: %0d vectors read, the recorder wrote %0d%s", vector_path,
               vectors, recorded, end_seen ? "" : " (no end line)");
    end
    if (vectors < MIN_VECTORS || reset_cycles == 0 || compared == 0 || errors != 0 || bad_line
        || !end_seen || recorded != vectors) begin
      $display("TEST FAILED: netlist replay (%0d cycles, %0d differences)", vectors, errors);
    end else begin
      $display("TEST PASSED: netlist replay");
    end
    $finish;
  end

endmodule
