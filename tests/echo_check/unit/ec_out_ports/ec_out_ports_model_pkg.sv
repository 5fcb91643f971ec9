// Reference model of the output ports from the specification: eight
// registers, SAFE_OUT at reset; a cycle's request (safe, else a checked
// write) enters the commit register at the edge closing the cycle and the
// ports at the next edge.
package ec_out_ports_model_pkg;

  class out_ports_model;
    ec_pkg::data_t safe_value[ec_pkg::NOUT];
    ec_pkg::data_t port_value[ec_pkg::NOUT];
    // The commit register: the request sampled at the last edge. Out of
    // reset it asks for SAFE_OUT.
    bit commit_safe;
    bit commit_we;
    logic [ec_pkg::OUT_IDX_W-1:0] commit_idx;
    ec_pkg::data_t commit_data;

    function new(ec_pkg::data_t safe_table[ec_pkg::NOUT]);
      safe_value = safe_table;
      reset();
    endfunction

    // Asynchronous reset: every port at its safe value at once.
    function void reset();
      port_value  = safe_value;
      commit_safe = 1'b1;
      commit_we   = 1'b0;
      commit_idx  = '0;
      commit_data = '0;
    endfunction

    // One rising clock edge with the inputs held during the cycle it closes.
    function void clock_edge(bit reset_active, bit write_enable,
                             logic [ec_pkg::OUT_IDX_W-1:0] index, ec_pkg::data_t data, bit safe);
      if (reset_active) begin
        reset();
        return;
      end
      if (commit_safe) begin
        port_value = safe_value;
      end else if (commit_we) begin
        port_value[commit_idx] = commit_data;
      end
      commit_safe = safe;
      commit_we   = write_enable;
      commit_idx  = index;
      commit_data = data;
    endfunction

    function ec_pkg::out_vec_t expected();
      ec_pkg::out_vec_t value;
      for (int port = 0; port < ec_pkg::NOUT; port++) value[port] = port_value[port];
      return value;
    endfunction

    function ec_pkg::out_vec_t safe_vector();
      ec_pkg::out_vec_t value;
      for (int port = 0; port < ec_pkg::NOUT; port++) value[port] = safe_value[port];
      return value;
    endfunction
  endclass

endpackage
