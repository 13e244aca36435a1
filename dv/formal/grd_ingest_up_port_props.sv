// One port's up state in the sample buffer against the ingest head
module grd_ingest_up_port_props #(
    parameter int PORT       = 0,
    parameter int HEAD_TO_UP = 11
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_head_up,
    input logic i_realign_left,
    input logic i_arr_active,
    input logic i_port_up
);

  localparam int QUIET_W = $clog2(HEAD_TO_UP + 1);

  logic               quiet;
  logic [QUIET_W-1:0] quiet_r;
  logic [QUIET_W-1:0] age_r;
  logic               head_up_r;
  logic               lost_early_r;

  assign quiet = !i_head_up && !i_realign_left && !i_arr_active;

  // Cycles the head has held the port down with no re-aligned sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !quiet) begin
      quiet_r <= '0;
    end else if (quiet_r != QUIET_W'(HEAD_TO_UP)) begin
      quiet_r <= quiet_r + QUIET_W'(1);
    end
  end

  // Head taken down again before its re-aligned sample was written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_realign_left) begin
      age_r <= '0;
    end else if (age_r != QUIET_W'(HEAD_TO_UP)) begin
      age_r <= age_r + QUIET_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    head_up_r <= i_head_up;
    if (!i_rst_n || i_realign_left) begin
      lost_early_r <= 1'b0;
    end else if (head_up_r && !i_head_up && 32'(age_r) < HEAD_TO_UP - 2) begin
      lost_early_r <= 1'b1;
    end
  end

  // verilog_format: off
  a_down_reaches_buffer: assert property (@(posedge i_clk)
      !i_rst_n || quiet_r != QUIET_W'(HEAD_TO_UP) || !i_port_up)
    else $error("%m: port %0d up in the buffer while the ingest head has held it down", PORT);

  c_up: cover property (@(posedge i_clk) i_rst_n && i_head_up && i_port_up);
  c_lost_after_up: cover property (@(posedge i_clk)
      i_rst_n && lost_early_r && quiet_r == QUIET_W'(HEAD_TO_UP));
`ifndef SYNTHESIS
  // The same rule as a sequence, for the simulator
  a_down_reaches_buffer_seq: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet [* HEAD_TO_UP] |=> !i_port_up)
    else $error("%m: port %0d still up in the buffer %0d cycles after the ingest head took it down",
                PORT, HEAD_TO_UP);
`endif
  // verilog_format: on

endmodule
