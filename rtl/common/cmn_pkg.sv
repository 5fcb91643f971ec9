// Shared definitions of the companion blocks: the register bus request and
// response structs that every block takes as type parameters by default.
package cmn_pkg;

  // Register bus: byte addresses, 32-bit words, always ready; the response
  // is registered and comes one cycle after its request.
  localparam int unsigned BUS_ADDR_W = 12;
  localparam int unsigned BUS_DATA_W = 32;
  localparam int unsigned BUS_STRB_W = BUS_DATA_W / 8;

  typedef logic [BUS_ADDR_W-1:0] bus_addr_t;
  typedef logic [BUS_DATA_W-1:0] bus_data_t;
  typedef logic [BUS_STRB_W-1:0] bus_strb_t;

  typedef struct packed {
    logic      valid;  // a request in this cycle
    logic      write;  // 1 write, 0 read
    bus_addr_t addr;   // byte address; bits 1:0 are ignored (word access)
    bus_data_t wdata;  // write data
    bus_strb_t wstrb;  // byte enables of a write
  } reg_req_t;

  typedef struct packed {
    logic      valid;  // the response to the request of the cycle before
    bus_data_t rdata;  // read data; 0 for a write or an error
    logic      error;  // unmapped address, read-only or locked field, bad key
  } reg_rsp_t;

  // Byte-enable merge of a write into a register's current value.
  function automatic bus_data_t apply_strobes(bus_data_t current, bus_data_t wdata,
                                              bus_strb_t wstrb);
    bus_data_t merged;
    merged = current;
    for (int unsigned byte_idx = 0; byte_idx < BUS_STRB_W; byte_idx++) begin
      if (wstrb[byte_idx]) begin
        merged[byte_idx*8+:8] = wdata[byte_idx*8+:8];
      end
    end
    return merged;
  endfunction

endpackage
