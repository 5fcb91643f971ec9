// Bench code shared by the companion blocks: a check report with the
// run's verdict, a register-bus driver that checks the one-cycle response
// rule on every transfer, and a cycle watchdog on the bus clock.
package cmn_tb_pkg;

  typedef cmn_pkg::reg_req_t reg_req_t;
  typedef cmn_pkg::reg_rsp_t reg_rsp_t;
  typedef cmn_pkg::bus_addr_t bus_addr_t;
  typedef cmn_pkg::bus_data_t bus_data_t;
  typedef cmn_pkg::bus_strb_t bus_strb_t;

  localparam bus_strb_t STRB_ALL = '1;

  // Checks and errors of one bench; prints TARGET lines and the verdict.
  class cmn_tb_report;
    string name;
    longint unsigned checks;
    longint unsigned errors;
    protected longint unsigned report_limit;

    function new(string name_in = "", int unsigned max_reports = 20);
      name = name_in;
      checks = 0;
      errors = 0;
      report_limit = longint'(max_reports);
    endfunction

    // Counts an error; the first report_limit are printed in full.
    function void error(string message);
      string prefix;
      errors++;
      prefix = "";
      if (name != "") prefix = {name, ": "};
      if (errors <= report_limit) $display("ERROR %s%s", prefix, message);
      if (errors == report_limit + 1) $display("ERROR further errors are counted only");
    endfunction

    // One pass/fail check: counted, and an error when ok is false.
    function void check(bit ok, string message);
      checks++;
      if (!ok) error(message);
    endfunction

    // Four-state compare (!==): an X or Z where a value is due fails.
    function void check_equal(string what, logic [63:0] got, logic [63:0] want);
      checks++;
      if (got !== want) error($sformatf("%s: expected 0x%0h, got 0x%0h", what, want, got));
    endfunction

    // A measured figure; make test collects every line that starts TARGET.
    function void target(string text);
      $display("TARGET %s", text);
    endfunction

    // Ends the run: TEST PASSED only with no error, at least one check and
    // the bench's own conditions met; otherwise TEST FAILED and exit 1.
    function void finish(string detail = "", bit conditions_met = 1'b1);
      if (checks == 0) error("no check was made");
      if (!conditions_met) error("the bench's end-of-run conditions were not met");
      if (errors == 0) begin
        $display("TEST PASSED: %0d checks%s", checks, detail);
        $finish;
      end else begin
        $display("TEST FAILED: %0d errors in %0d checks%s", errors, checks, detail);
        $fatal(1, "test failed");
      end
    endfunction
  endclass

  // Drives cmn_bus_if through its clocking block. Every task starts and ends
  // just after a rising edge. drive_cycle is the per-cycle primitive; the
  // others are built from it. The response rule is checked on every cycle
  // the driver runs: a valid response exactly one cycle after each request,
  // none otherwise, and rdata 0 on a write or an error.
  class cmn_bus_driver;
    virtual cmn_bus_if vif;
    cmn_tb_report report;
    // Edges seen through drive_cycle/idle (the cycle an error line names).
    longint unsigned cycle;
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned error_responses;
    // When 0, drive_cycle leaves the response rule to the bench (a bench
    // whose own model says when a response is due, e.g. around a reset).
    bit check_rule;
    protected reg_req_t last_req;
    protected bit last_valid;
    // The cycle before was not judged: its request's response is unknown.
    protected bit last_unjudged;

    function new(virtual cmn_bus_if vif_in, cmn_tb_report report_in);
      vif = vif_in;
      report = report_in;
      cycle = 0;
      reads = 0;
      writes = 0;
      error_responses = 0;
      check_rule = 1'b1;
      last_req = '0;
      last_valid = 1'b0;
    endfunction

    // Forget an outstanding request (after a reset of the block).
    function void reset_seen();
      last_valid = 1'b0;
      last_req = '0;
      last_unjudged = 1'b1;
    endfunction

    static function reg_req_t make_req(bit write, bus_addr_t addr, bus_data_t wdata = '0,
                                       bus_strb_t wstrb = STRB_ALL);
      reg_req_t req;
      req.valid = 1'b1;
      req.write = write;
      req.addr  = addr;
      req.wdata = write ? wdata : '0;
      req.wstrb = write ? wstrb : '0;
      return req;
    endfunction

    // Drives req for the coming edge, waits for it and returns the response
    // sampled at that edge: the answer to the request of the cycle before.
    task automatic drive_cycle(input reg_req_t req, output reg_rsp_t rsp);
      string kind;
      vif.cb.req <= req;
      @(vif.cb);
      cycle++;
      rsp = vif.cb.rsp;
      if (vif.cb.rst_ni !== 1'b1 || !check_rule) begin
        // In reset the block drops the request; no response is due. The
        // cycle after an unjudged one is not judged either.
        last_valid = 1'b0;
        last_unjudged = 1'b1;
        return;
      end
      if (last_unjudged) begin
        last_unjudged = 1'b0;
        last_valid = req.valid;
        last_req = req;
        return;
      end
      kind = "read";
      if (last_req.write) kind = "write";
      if (last_valid) begin
        report.check(rsp.valid === 1'b1, $sformatf(
                     "bus cycle %0d: no response one cycle after the %s of 0x%03h",
                     cycle,
                     kind,
                     last_req.addr
                     ));
        if (rsp.valid === 1'b1 && (last_req.write || rsp.error === 1'b1)) begin
          if (rsp.error === 1'b1) kind = "error";
          report.check(rsp.rdata === '0, $sformatf(
                       "bus cycle %0d: rdata 0x%0h not 0 on a %s response at 0x%03h",
                       cycle,
                       rsp.rdata,
                       kind,
                       last_req.addr
                       ));
        end
      end else begin
        report.check(rsp.valid === 1'b0, $sformatf(
                     "bus cycle %0d: response with no request the cycle before", cycle));
      end
      last_valid = req.valid;
      last_req   = req;
    endtask

    // Idle cycles: no request, responses still checked.
    task automatic idle(int unsigned cycles = 1);
      reg_rsp_t rsp;
      for (int unsigned idx = 0; idx < cycles; idx++) drive_cycle('0, rsp);
    endtask

    // One request and its response, two cycles in all.
    task automatic transfer(input reg_req_t req, output reg_rsp_t rsp);
      reg_rsp_t ignored;
      drive_cycle(req, ignored);
      drive_cycle('0, rsp);
      if (req.write) writes++;
      else reads++;
      if (rsp.error === 1'b1) error_responses++;
    endtask

    // Write; returns the error bit of the response.
    task automatic write(input bus_addr_t addr, input bus_data_t wdata,
                         input bus_strb_t wstrb = STRB_ALL, output bit error);
      reg_rsp_t rsp;
      transfer(make_req(1'b1, addr, wdata, wstrb), rsp);
      error = rsp.error;
    endtask

    // Read; returns the data and the error bit of the response.
    task automatic read(input bus_addr_t addr, output bus_data_t rdata, output bit error);
      reg_rsp_t rsp;
      transfer(make_req(1'b0, addr), rsp);
      rdata = rsp.rdata;
      error = rsp.error;
    endtask

    // Write that must be accepted (no error response).
    task automatic write_ok(input bus_addr_t addr, input bus_data_t wdata,
                            input bus_strb_t wstrb = STRB_ALL);
      bit error;
      write(addr, wdata, wstrb, error);
      report.check(
          error === 1'b0, $sformatf(
          "bus cycle %0d: write of 0x%0h to 0x%03h answered with an error", cycle, wdata, addr));
    endtask

    // Read that must be accepted; returns the data.
    task automatic read_ok(input bus_addr_t addr, output bus_data_t rdata);
      bit error;
      read(addr, rdata, error);
      report.check(error === 1'b0, $sformatf(
                   "bus cycle %0d: read of 0x%03h answered with an error", cycle, addr));
    endtask

    // Read compared with an expected value on the bits of mask.
    task automatic read_check(input bus_addr_t addr, input bus_data_t want,
                              input bus_data_t mask = '1, input string what = "");
      bus_data_t rdata;
      string label;
      label = "";
      if (what != "") label = {" (", what, ")"};
      read_ok(addr, rdata);
      report.check((rdata & mask) === (want & mask), $sformatf(
                   "bus cycle %0d: read of 0x%03h%s: expected 0x%0h, got 0x%0h (mask 0x%0h)",
                   cycle,
                   addr,
                   label,
                   want & mask,
                   rdata & mask,
                   mask
                   ));
    endtask

    // Write that must be refused: error set, rdata 0.
    task automatic expect_write_error(input bus_addr_t addr, input bus_data_t wdata,
                                      input bus_strb_t wstrb = STRB_ALL);
      bit error;
      write(addr, wdata, wstrb, error);
      report.check(
          error === 1'b1, $sformatf(
          "bus cycle %0d: write of 0x%0h to 0x%03h accepted, an error was due", cycle, wdata, addr
          ));
    endtask

    // Read that must be refused: error set, rdata 0.
    task automatic expect_read_error(input bus_addr_t addr);
      bus_data_t rdata;
      bit error;
      read(addr, rdata, error);
      report.check(error === 1'b1, $sformatf(
                   "bus cycle %0d: read of 0x%03h accepted, an error was due", cycle, addr));
    endtask
    // Cycle watchdog: fork it once; after limit rising edges of the bus
    // clock (or +watchdog=N) the run ends with TEST FAILED, so a hung bench
    // cannot pass.
    task automatic watchdog(longint unsigned limit);
      longint unsigned limit_used;
      longint unsigned count;
      limit_used = limit;
      void'($value$plusargs("watchdog=%d", limit_used));
      count = 0;
      forever begin
        @(posedge vif.clk_i);
        count++;
        if (count >= limit_used) begin
          $display("TEST FAILED: watchdog after %0d cycles", count);
          $fatal(1, "watchdog");
        end
      end
    endtask
  endclass

endpackage
