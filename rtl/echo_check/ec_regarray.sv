// echo-check flop array wrapper: one write port, NUM_READ combinational read
// ports, optional asynchronous reset and synchronous clear to RESET_VALUE.
// Holds the program banks (no reset) and both machines' register files.
module ec_regarray #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned NUM_READ = 1,
    parameter bit HAS_RESET = 1'b1,
    parameter logic [DEPTH-1:0][WIDTH-1:0] RESET_VALUE = '0,
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           we_i,
    input  logic [   IDX_W-1:0]            waddr_i,
    input  logic [   WIDTH-1:0]            wdata_i,
    input  logic [NUM_READ-1:0][IDX_W-1:0] raddr_i,
    output logic [NUM_READ-1:0][WIDTH-1:0] rdata_o
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [DEPTH-1:0] entry_we;

  // Decoded per-entry write enables: an index at or above DEPTH matches no
  // entry, so such a write is ignored without a separate range check.
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      entry_we[i] = we_i && (waddr_i == IDX_W'(i));
    end
  end

  if (HAS_RESET) begin : gen_reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mem_q <= RESET_VALUE;
      end else if (clear_i) begin
        mem_q <= RESET_VALUE;
      end else begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if (entry_we[i]) begin
            mem_q[i] <= wdata_i;
          end
        end
      end
    end
  end else begin : gen_no_reset
    // Plain data flops for arrays that never need an initial value: no reset
    // tree, and rst_ni and clear_i are read only by the assertions below.
    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (entry_we[i]) begin
          mem_q[i] <= wdata_i;
        end
      end
    end
  end

  // Decoded AND-OR read select: a parallel one-hot mux with no priority
  // chain, and an index at or above DEPTH selects nothing and reads 0.
  always_comb begin
    for (int unsigned p = 0; p < NUM_READ; p++) begin
      rdata_o[p] = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        rdata_o[p] = rdata_o[p] | ({WIDTH{raddr_i[p] == IDX_W'(i)}} & mem_q[i]);
      end
    end
  end

`ifndef SYNTHESIS
  logic write_in_range;
  logic clear_active;
  assign write_in_range = we_i && (32'(waddr_i) < DEPTH);
  assign clear_active   = HAS_RESET && clear_i;

  initial begin
    a_params_valid :
    assert (DEPTH >= 1 && WIDTH >= 1 && NUM_READ >= 1)
    else $fatal(1, "ec_regarray: DEPTH, WIDTH and NUM_READ must be at least 1");
  end

  // verilog_format: off
  // A write in range and not overridden by a clear lands at the edge.
  a_write_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_in_range && !clear_active
    |=> mem_q[$past(waddr_i)] == $past(wdata_i))
  else $error("ec_regarray: write did not land");

  // A clear wins over a write and restores every entry.
  a_clear_restores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_active
    |=> mem_q == RESET_VALUE)
  else $error("ec_regarray: clear did not restore RESET_VALUE");

  // Without a write or clear the array holds.
  a_hold_without_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_in_range && !clear_active
    |=> $stable(mem_q))
  else $error("ec_regarray: array changed without a write");
  // verilog_format: on

  // Combinational reads: an in-range index returns its entry, any other 0.
  always_comb begin
    for (int unsigned p = 0; p < NUM_READ; p++) begin
      a_read_value :
      assert final (
        (32'(raddr_i[p]) < DEPTH) ? (rdata_o[p] == mem_q[raddr_i[p]]) : (rdata_o[p] == '0))
      else $error("ec_regarray: read port %0d returned a wrong value", p);
    end
  end
`endif

endmodule
