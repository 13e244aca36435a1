// Up state of each port in the sample buffer against the ingest head: once
// the head has held a port down, with no re-aligned sample of that port
// leaving the head, for as long as a sample takes from the head's decision to
// the buffer's up state, the buffer reads the port down. A re-aligned sample
// that left the head before a later port down must therefore never leave the
// buffer's up state set. Array mode is not checked.
module grd_ingest_up_props
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = SMALL_PORTS
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_PORTS-1:0] i_head_up,
    input logic                 i_s1_valid,
    input logic [   PORT_W-1:0] i_s1_port,
    input logic                 i_s1_realign,
    input logic                 i_arr_active,
    input logic [NUM_PORTS-1:0] i_port_up
);

  // Head decision to the buffer's up state: three head stages, the notches,
  // requantization and the buffer's own register
  localparam int HEAD_TO_UP = 3 + NOTCHES * NOTCH_LAT + 1 + 1;

  // The checks of each port sit in a module of their own, because Verilator
  // misjudges |=> inside a generate loop of more than one iteration
  // A re-aligned sample in stage 1 left the head a cycle ago
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    grd_ingest_up_port_props #(
        .PORT      (p),
        .HEAD_TO_UP(HEAD_TO_UP)
    ) u_port (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_head_up     (i_head_up[p]),
        .i_realign_left(i_s1_valid && i_s1_realign && i_s1_port == PORT_W'(p)),
        .i_arr_active  (i_arr_active),
        .i_port_up     (i_port_up[p])
    );
  end

endmodule
