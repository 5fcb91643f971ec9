// Key sequence and window judgment of the watchdog: a first key then a
// second key; the second key is a valid service only while the counter is
// above zero and at or below the window value.
module wdog_key (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           en_i,
    input  logic           key_valid_i,
    input  wdog_pkg::key_t key_i,
    input  wdog_pkg::cnt_t cnt_i,
    input  wdog_pkg::cnt_t window_i,
    input  logic           clear_i,
    output logic           service_o,
    output logic           early_o,
    output logic           badkey_o,
    output logic           first_o
);

  logic first_q;
  logic judged;
  logic is_key1;
  logic is_key2;
  logic second_in_order;
  logic in_window;
  logic first_d;

  // Keys count only while enabled; the window is sampled in the judge cycle.
  assign judged = en_i && key_valid_i;
  assign is_key1 = (key_i == wdog_pkg::SERVICE_KEY1);
  assign is_key2 = (key_i == wdog_pkg::SERVICE_KEY2);
  assign second_in_order = judged && is_key2 && first_q;
  assign in_window = (cnt_i != '0) && (cnt_i <= window_i);

  assign service_o = second_in_order && in_window;
  // A second key at zero is neither: the expiry of that cycle decides.
  assign early_o = second_in_order && (cnt_i > window_i);
  // Wrong value, second key first, or a repeated first key.
  assign badkey_o = judged && !(is_key1 && !first_q) && !(is_key2 && first_q);

  always_comb begin
    if (!en_i || clear_i) begin
      first_d = 1'b0;
    end else if (key_valid_i) begin
      first_d = is_key1 && !first_q;
    end else begin
      first_d = first_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
    end else begin
      first_q <= first_d;
    end
  end

  assign first_o = first_q;

`ifndef SYNTHESIS
  // verilog_format: off
  a_one_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({service_o, early_o, badkey_o}))
  else $error("wdog_key: more than one verdict for one key");

  a_verdict_needs_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (service_o || early_o || badkey_o) |-> judged)
  else $error("wdog_key: a verdict without a judged key");

  a_first_only_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_q |-> $past(en_i))
  else $error("wdog_key: first key state while disabled");
  // verilog_format: on
`endif

endmodule
