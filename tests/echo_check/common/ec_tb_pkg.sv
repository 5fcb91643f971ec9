// Self-checking scaffolding shared by the unit benches: check and error
// counts, error lines up to a report limit and the end-of-run verdict.
package ec_tb_pkg;

  // The results of one bench, or of one harness inside a bench. Where an
  // error line names the cycle, time or model state, the bench puts that
  // into the message itself.
  class ec_tb_report;
    int unsigned checks;
    int unsigned errors;
    // Errors printed in full; later ones are counted silently, or end the
    // run at once when stop_at_limit is set.
    protected int unsigned report_limit;
    protected bit stop_at_limit;

    function new(int unsigned max_reports, bit fatal_at_limit = 1'b0);
      checks = 0;
      errors = 0;
      report_limit = max_reports;
      stop_at_limit = fatal_at_limit;
    endfunction

    // A bench that extends the report may add context to each line; at the
    // limit, before_stop() prints what the bench has measured so far.
    virtual function void error(string message);
      errors++;
      if (errors <= report_limit) $display("ERROR %s", message);
      if (stop_at_limit && errors >= report_limit) begin
        before_stop();
        $display("TEST FAILED: %0d errors", errors);
        $fatal(1, "too many errors");
      end
    endfunction

    virtual function void before_stop();
    endfunction

    // One four-state compare (!==) in a bench cycle; the error line is built
    // only on a mismatch.
    function void check_equal(int unsigned cycle, string what, logic [31:0] got, logic [31:0] want);
      checks++;
      if (got !== want) begin
        error($sformatf("cycle %0d: %s: expected 0x%0h, got 0x%0h", cycle, what, want, got));
      end
    endfunction

    // Ends the run. It passes only with no error counted, at least one check
    // made and the bench's own conditions met; detail follows the counts.
    function void finish(string detail, bit conditions_met = 1'b1);
      if (checks == 0) error("no check was made");
      if (errors == 0 && conditions_met) begin
        $display("TEST PASSED: %0d checks%s", checks, detail);
        $finish;
      end else begin
        $display("TEST FAILED: %0d errors in %0d checks%s", errors, checks, detail);
        $fatal(1, "test failed");
      end
    endfunction
  endclass

endpackage
