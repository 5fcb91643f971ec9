// One ec_regarray configuration with its own stimulus and model array:
// reset and clear values, writes read back on every port, read during
// write, out-of-range indexes, mid-cycle reset and random traffic.
module regarray_harness #(
    parameter int unsigned DEPTH = 24,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned NUM_READ = 2,
    parameter bit HAS_RESET = 1'b1,
    parameter logic [DEPTH-1:0][WIDTH-1:0] RESET_VALUE = '0,
    parameter int unsigned INSTANCE_ID = 0,
    parameter int unsigned NUM_RANDOM_CYCLES = 3000
) (
    input logic clk_i,
    input int   seed_i
);

  localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned INDEX_SPAN = 2 ** IDX_W;
  localparam int unsigned MAX_REPORTS = 10;

  logic rst_n;
  logic clear;
  logic we;
  logic [IDX_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [NUM_READ-1:0][IDX_W-1:0] raddr;
  logic [NUM_READ-1:0][WIDTH-1:0] rdata;

  int unsigned read_during_write;
  int unsigned clear_over_write;
  int unsigned out_of_range_writes;
  int unsigned resets;
  bit done;

  logic [WIDTH-1:0] model_mem[DEPTH];
  bit model_known[DEPTH];

  ec_regarray #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .NUM_READ   (NUM_READ),
      .HAS_RESET  (HAS_RESET),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .clear_i(clear),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // Each configuration counts, limits and labels its own errors.
  ec_tb_pkg::ec_tb_report results = new(MAX_REPORTS);

  function automatic void report(string message);
    results.error($sformatf(
                  "[DEPTH %0d WIDTH %0d NUM_READ %0d HAS_RESET %0d] t=%0t: %s",
                  DEPTH,
                  WIDTH,
                  NUM_READ,
                  HAS_RESET,
                  $time,
                  message
                  ));
  endfunction

  function automatic void model_to_reset_values();
    for (int entry = 0; entry < DEPTH; entry++) begin
      model_mem[entry]   = RESET_VALUE[entry];
      model_known[entry] = 1'b1;
    end
  endfunction

  // The array at a clock edge, from the inputs held across it.
  function automatic void model_edge();
    if (HAS_RESET && rst_n !== 1'b1) return;
    if (HAS_RESET && clear) begin
      if (we) clear_over_write++;
      model_to_reset_values();
    end else if (we) begin
      if (int'(waddr) < DEPTH) begin
        model_mem[int'(waddr)]   = wdata;
        model_known[int'(waddr)] = 1'b1;
      end else begin
        out_of_range_writes++;
      end
    end
  endfunction

  // Compares every read port with the model at its current index; an entry
  // never written since time 0 in an array without reset is not known.
  function automatic void check_ports(string where);
    for (int port = 0; port < NUM_READ; port++) begin
      int index;
      logic [WIDTH-1:0] expected;
      index = int'(raddr[port]);
      if (index >= DEPTH) expected = '0;
      else if (!model_known[index]) continue;
      else expected = model_mem[index];
      results.checks++;
      if (rdata[port] !== expected) begin
        report(
            $sformatf(
            "%s: port %0d index %0d read %h, expected %h", where, port, index, rdata[port], expected
            ));
      end
    end
  endfunction

  // Reads every index, in range and out of it, on every port, one time unit
  // per step, then restores the read indexes.
  task automatic sweep(string where);
    logic [NUM_READ-1:0][IDX_W-1:0] saved;
    saved = raddr;
    for (int base = 0; base < INDEX_SPAN; base += NUM_READ) begin
      for (int port = 0; port < NUM_READ; port++) begin
        raddr[port] = IDX_W'((base + port * 7 + port) % INDEX_SPAN);
      end
      #1;
      check_ports(where);
    end
    // Each port also reads every index itself.
    for (int port = 0; port < NUM_READ; port++) begin
      for (int index = 0; index < INDEX_SPAN; index += 4) begin
        raddr = saved;
        raddr[port] = IDX_W'(index);
        #1;
        check_ports(where);
      end
    end
    raddr = saved;
    #1;
  endtask

  function automatic logic [IDX_W-1:0] random_index(bit allow_out_of_range);
    if (allow_out_of_range && INDEX_SPAN > DEPTH && $urandom_range(7, 0) == 0) begin
      return IDX_W'($urandom_range(INDEX_SPAN - 1, DEPTH));
    end
    return IDX_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [63:0] wide;
    wide = {$urandom, $urandom};
    case ($urandom_range(
        7, 0
    ))
      0: return '0;
      1: return '1;
      default: return wide[WIDTH-1:0];
    endcase
  endfunction

  // One clock cycle: inputs after the falling edge, old values visible
  // before the rising edge, new values right after it.
  task automatic one_cycle(bit write, logic [IDX_W-1:0] write_index, logic [WIDTH-1:0] write_word,
                           bit clear_all, bit read_the_write);
    @(negedge clk_i);
    we = write;
    waddr = write_index;
    wdata = write_word;
    clear = clear_all;
    for (int port = 0; port < NUM_READ; port++) raddr[port] = random_index(1'b1);
    if (read_the_write) begin
      raddr[$urandom_range(NUM_READ-1, 0)] = write_index;
      if (write && int'(write_index) < DEPTH && model_known[int'(write_index)]) begin
        read_during_write++;
      end
    end
    #1;
    check_ports("before the edge");
    @(posedge clk_i);
    model_edge();
    #1;
    check_ports("after the edge");
  endtask

  // Asserts reset a random time into the cycle, checks every entry in that
  // same half cycle, holds it across zero to two edges with writes and
  // clears presented, releases it between edges.
  task automatic reset_mid_cycle();
    resets++;
    @(negedge clk_i);
    we = 1'b0;
    clear = 1'b0;
    repeat ($urandom_range(5, 1)) #1;
    rst_n = 1'b0;
    if (HAS_RESET) model_to_reset_values();
    #1;
    sweep("reset asserted mid-cycle");
    repeat ($urandom_range(
        2, 0
    )) begin
      @(negedge clk_i);
      we = 1'b1;
      waddr = random_index(1'b0);
      wdata = random_word();
      clear = 1'($urandom_range(1, 0));
      @(posedge clk_i);
      if (!HAS_RESET) model_edge();
      #1;
      check_ports("held in reset");
    end
    @(negedge clk_i);
    we = 1'b0;
    clear = 1'b0;
    rst_n = 1'b1;
    #1;
    sweep("reset released");
  endtask

  initial begin
    process stimulus;
    read_during_write = 0;
    clear_over_write = 0;
    out_of_range_writes = 0;
    resets = 0;
    done = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) model_known[entry] = 1'b0;
    #1;
    stimulus = process::self();
    stimulus.srandom(seed_i * 16 + int'(INSTANCE_ID));
    rst_n = 1'b1;
    we = 1'b0;
    clear = 1'b0;
    waddr = '0;
    wdata = '0;
    raddr = '0;

    // From the random initial state: only out-of-range reads are known.
    repeat (2) @(posedge clk_i);
    #1;
    sweep("random initial state");
    reset_mid_cycle();

    // Write every entry, then read it back on every port after the edge,
    // with the read index equal to the write index before the edge.
    for (int entry = 0; entry < DEPTH; entry++) begin
      one_cycle(1'b1, IDX_W'(entry), random_word(), 1'b0, 1'b1);
      for (int port = 0; port < NUM_READ; port++) begin
        raddr[port] = IDX_W'(entry);
      end
      #1;
      check_ports("write then read, every port");
    end
    sweep("after writing every entry");

    // Overwrite while reading the same entry: the old value holds until
    // the edge.
    for (int entry = 0; entry < DEPTH; entry++) begin
      one_cycle(1'b1, IDX_W'(entry), ~model_mem[entry], 1'b0, 1'b1);
    end

    // Writes to every out-of-range index change nothing.
    for (int index = DEPTH; index < INDEX_SPAN; index++) begin
      one_cycle(1'b1, IDX_W'(index), random_word(), 1'b0, 1'b0);
    end
    sweep("after out-of-range writes");

    // Clear together with a write: with a reset the clear wins, without
    // one the clear is ignored and the write lands.
    one_cycle(1'b1, IDX_W'($urandom_range(DEPTH - 1, 0)), random_word(), 1'b1, 1'b1);
    sweep("after clear with a write");
    for (int entry = 0; entry < DEPTH; entry += 3) begin
      one_cycle(1'b1, IDX_W'(entry), random_word(), 1'b0, 1'b0);
    end
    one_cycle(1'b0, '0, '0, 1'b1, 1'b0);
    sweep("after clear alone");

    // Random traffic against the model, resets and sweeps now and then.
    for (int count = 0; count < int'(NUM_RANDOM_CYCLES); count++) begin
      if ($urandom_range(299, 0) == 0) begin
        reset_mid_cycle();
      end else begin
        one_cycle(1'($urandom_range(3, 0) != 0), random_index(1'b1), random_word(), $urandom_range(
                  63, 0) == 0, $urandom_range(3, 0) == 0);
        if ($urandom_range(199, 0) == 0) sweep("random traffic");
      end
    end
    sweep("end of traffic");

    if (read_during_write == 0 || out_of_range_writes == 0 && INDEX_SPAN > DEPTH) begin
      report("a directed case was not reached");
    end
    if (HAS_RESET && clear_over_write == 0) report("clear over write was not reached");
    $display("regarray DEPTH %0d WIDTH %0d NUM_READ %0d HAS_RESET %0d: %0d checks, %0d errors,",
             DEPTH, WIDTH, NUM_READ, HAS_RESET, results.checks, results.errors);
    $display("  read during write %0d, clear over write %0d, out-of-range writes %0d, resets %0d",
             read_during_write, clear_over_write, out_of_range_writes, resets);
    done = 1'b1;
  end

endmodule
