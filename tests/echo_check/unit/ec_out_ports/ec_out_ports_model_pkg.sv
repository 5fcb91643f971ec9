// Reference model of the output ports from the specification: eight
// registers, SAFE_OUT at reset and whenever safe is high, else a checked
// write loads its port at the clock edge closing the cycle.
package ec_out_ports_model_pkg;

  class out_ports_model;
    ec_pkg::data_t safe_value[ec_pkg::NOUT];
    ec_pkg::data_t port_value[ec_pkg::NOUT];

    function new(ec_pkg::data_t safe_table[ec_pkg::NOUT]);
      safe_value = safe_table;
      reset();
    endfunction

    // Asynchronous reset: every port at its safe value at once.
    function void reset();
      port_value = safe_value;
    endfunction

    // One rising clock edge with the inputs held during the cycle it closes.
    function void clock_edge(bit reset_active, bit write_enable,
                             logic [ec_pkg::OUT_IDX_W-1:0] index, ec_pkg::data_t data, bit safe);
      if (reset_active || safe) begin
        port_value = safe_value;
      end else if (write_enable) begin
        port_value[index] = data;
      end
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
