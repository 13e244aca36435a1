// Helpers shared by the channel control modules
package grd_chan_pkg;
  import grd_pkg::*;

  // Port-indexed reads, bounded to the ports that exist. The arrays are
  // passed at the largest port count and only the first num_ports are read.
  function automatic logic [BLK_IDX_W-1:0] port_block(logic [MAX_PORTS-1:0][BLK_IDX_W-1:0] blocks,
                                                      logic [PORT_W-1:0] port, int num_ports);
    logic [BLK_IDX_W-1:0] value;
    value = '0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (p < num_ports && port == PORT_W'(p)) begin
        value = blocks[p];
      end
    end
    return value;
  endfunction

  function automatic logic port_bit(logic [MAX_PORTS-1:0] bits, logic [PORT_W-1:0] port,
                                    int num_ports);
    logic value;
    value = 1'b0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (p < num_ports && port == PORT_W'(p)) begin
        value = bits[p];
      end
    end
    return value;
  endfunction

endpackage
