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
  localparam int QUIET_W = $clog2(HEAD_TO_UP + 1);

  logic [NUM_PORTS-1:0]              realign_left;
  logic [NUM_PORTS-1:0]              quiet;
  logic [NUM_PORTS-1:0][QUIET_W-1:0] quiet_r;
  logic [NUM_PORTS-1:0][QUIET_W-1:0] age_r;
  logic [NUM_PORTS-1:0]              head_up_r;
  logic [NUM_PORTS-1:0]              lost_early_r;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // A re-aligned sample in stage 1 left the head a cycle ago
    assign realign_left[p] = i_s1_valid && i_s1_realign && i_s1_port == PORT_W'(p);
    assign quiet[p]        = !i_head_up[p] && !realign_left[p] && !i_arr_active;

    // Cycles the head has held the port down with no re-aligned sample
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !quiet[p]) begin
        quiet_r[p] <= '0;
      end else if (quiet_r[p] != QUIET_W'(HEAD_TO_UP)) begin
        quiet_r[p] <= quiet_r[p] + QUIET_W'(1);
      end
    end

    // Head taken down again before its re-aligned sample was written
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || realign_left[p]) begin
        age_r[p] <= '0;
      end else if (age_r[p] != QUIET_W'(HEAD_TO_UP)) begin
        age_r[p] <= age_r[p] + QUIET_W'(1);
      end
    end

    always_ff @(posedge i_clk) begin
      head_up_r[p] <= i_head_up[p];
      if (!i_rst_n || realign_left[p]) begin
        lost_early_r[p] <= 1'b0;
      end else if (head_up_r[p] && !i_head_up[p] && 32'(age_r[p]) < HEAD_TO_UP - 2) begin
        lost_early_r[p] <= 1'b1;
      end
    end

    // verilog_format: off
    a_down_reaches_buffer: assert property (@(posedge i_clk)
        !i_rst_n || quiet_r[p] != QUIET_W'(HEAD_TO_UP) || !i_port_up[p])
      else $error("%m: port %0d up in the buffer while the ingest head has held it down", p);

    c_up: cover property (@(posedge i_clk) i_rst_n && i_head_up[p] && i_port_up[p]);
    c_lost_after_up: cover property (@(posedge i_clk)
        i_rst_n && lost_early_r[p] && quiet_r[p] == QUIET_W'(HEAD_TO_UP));
`ifndef SYNTHESIS
    // The same rule as a sequence, for the simulator
    a_down_reaches_buffer_seq: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        quiet[p] [* HEAD_TO_UP] |=> !i_port_up[p])
      else $error("%m: port %0d still up in the buffer %0d cycles after the ingest head took it down",
                  p, HEAD_TO_UP);
`endif
    // verilog_format: on
  end

endmodule
