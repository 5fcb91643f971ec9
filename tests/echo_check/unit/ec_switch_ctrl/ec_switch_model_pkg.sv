// Reference model of the run-time switch timeline, written from the
// specification: capture in cycle 0, drain in cycles 1-4, load in cycle 5,
// acknowledge from cycle 6 until valid is sampled low, or for cycle 6 alone
// when valid was sampled low in any of cycles 1 to 5.
package ec_switch_model_pkg;

  localparam int unsigned DRAIN_FIRST = 1;
  localparam int unsigned DRAIN_LAST = 4;
  localparam int unsigned LOAD_CYCLE = 5;
  localparam int unsigned ACK_CYCLE = 6;

  class switch_model;
    ec_pkg::switch_state_e state;
    int unsigned cycle_in_switch;  // 1-4 in DRAIN, 5 in LOAD, 6 and on in ACK
    bit bank;
    bit [5:0] entry_pc;
    bit clear;
    bit released;  // valid sampled low in the drain or load of this request
    bit started;

    function new();
      reset();
    endfunction

    // Asynchronous reset: idle, not started, nothing captured.
    function void reset();
      state = ec_pkg::SW_IDLE;
      cycle_in_switch = 0;
      bank = 1'b0;
      entry_pc = 6'd0;
      clear = 1'b0;
      released = 1'b0;
      started = 1'b0;
    endfunction

    // One rising edge with the request as sampled at that edge.
    function void step(bit valid, bit req_bank, bit [5:0] req_entry_pc, bit req_clear);
      case (state)
        ec_pkg::SW_IDLE: begin
          if (valid) begin
            bank = req_bank;
            entry_pc = req_entry_pc;
            clear = req_clear;
            released = 1'b0;
            state = ec_pkg::SW_DRAIN;
            cycle_in_switch = DRAIN_FIRST;
          end
        end
        ec_pkg::SW_DRAIN: begin
          if (!valid) released = 1'b1;
          cycle_in_switch++;
          if (cycle_in_switch == LOAD_CYCLE) state = ec_pkg::SW_LOAD;
        end
        ec_pkg::SW_LOAD: begin
          if (!valid) released = 1'b1;
          cycle_in_switch++;
          state   = ec_pkg::SW_ACK;
          started = 1'b1;
        end
        default: begin
          // A released request is acknowledged in cycle 6 only; a valid that
          // has risen again meanwhile is a new request, taken in IDLE.
          cycle_in_switch++;
          if (!valid || released) begin
            state = ec_pkg::SW_IDLE;
            cycle_in_switch = 0;
          end
        end
      endcase
    endfunction

    function bit ack();
      return state == ec_pkg::SW_ACK;
    endfunction

    function bit pending();
      return state == ec_pkg::SW_DRAIN || state == ec_pkg::SW_LOAD;
    endfunction

    function bit fetch_stop();
      return !started || pending();
    endfunction

    function bit load();
      return state == ec_pkg::SW_LOAD;
    endfunction

    function bit clear_out();
      return load() && clear;
    endfunction
  endclass

endpackage
