// Ordering and flush of grd_async_fifo across its two clocks, seen at its ports
//
// A side's session runs while it is up. Both sides go down on a reset of
// either, and the write side comes back up only after the read side has been
// down, so the n-th read of a read session returns the n-th write of the
// write session that it overlaps. The write side's record is cleared when it
// comes back up rather than when it goes down, because the read side may still
// take entries of the old session for a few of its clocks.
module grd_async_fifo_props #(
    parameter int WIDTH = 8,
    parameter int DEPTH_LOG2 = 4,
    localparam int TRACK_W = DEPTH_LOG2 + 2
) (
    input logic               i_wr_clk,
    input logic               i_wr_rst_n,
    input logic               i_wr_valid,
    input logic               o_wr_ready,
    input logic [  WIDTH-1:0] i_wr_data,
    input logic               o_wr_peer_down,
    input logic               i_rd_clk,
    input logic               i_rd_rst_n,
    input logic               o_rd_valid,
    input logic               i_rd_ready,
    input logic [  WIDTH-1:0] o_rd_data,
    input logic               o_rd_peer_down,
    input logic [TRACK_W-1:0] i_track
);

  logic               wr_live;
  logic               wr_live_r;
  logic               push;
  logic               push_tracked;
  logic [TRACK_W-1:0] pushed_r;
  logic [TRACK_W-1:0] track_r;
  logic               track_set_r = 1'b0;
  logic               tracked_r;
  logic [  WIDTH-1:0] tracked_data_r;
  logic [        1:0] sessions_r = '0;

  logic               rd_live;
  logic               pop;
  logic [TRACK_W-1:0] popped_r;

  assign wr_live      = i_wr_rst_n && !o_wr_peer_down;
  assign rd_live      = i_rd_rst_n && !o_rd_peer_down;
  assign push         = i_wr_valid && o_wr_ready;
  assign push_tracked = push && (wr_live && !wr_live_r ? '0 : pushed_r) == track_r;
  assign pop          = o_rd_valid && i_rd_ready;

  // Tracked write, picked by the proof or drawn in simulation in the first
  // reset. It stays fixed, because a later reset may come while the read side
  // still takes entries of the old session.
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n && !track_set_r) begin
`ifdef SYNTHESIS
      track_r <= i_track;
`else
      track_r <= TRACK_W'($urandom);
`endif
      track_set_r <= 1'b1;
    end
  end

  // Write session
  always_ff @(posedge i_wr_clk) begin
    wr_live_r <= wr_live;
    if (wr_live && !wr_live_r && sessions_r != 2'd3) begin
      sessions_r <= sessions_r + 1'b1;
    end
    if (wr_live && !wr_live_r) begin
      pushed_r  <= TRACK_W'(push);
      tracked_r <= push_tracked;
    end else if (push) begin
      pushed_r <= pushed_r + 1'b1;
      if (push_tracked) begin
        tracked_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (push_tracked) begin
      tracked_data_r <= i_wr_data;
    end
  end

  // Read session
  always_ff @(posedge i_rd_clk) begin
    if (!rd_live) begin
      popped_r <= '0;
    end else begin
      popped_r <= popped_r + TRACK_W'(pop);
    end
  end

  // verilog_format: off
  a_order: assert property (@(posedge i_rd_clk)
      !(pop && popped_r == track_r) || (tracked_r && o_rd_data == tracked_data_r))
    else $error("%m: entry read out of order, lost, duplicated or kept across a flush");

  c_tracked: cover property (@(posedge i_rd_clk)
      pop && popped_r == track_r && track_r == TRACK_W'(2));
`ifndef SYNTHESIS
  // A second session is deeper than the cover trace of the proof
  c_after_flush: cover property (@(posedge i_rd_clk)
      pop && popped_r == track_r && sessions_r == 2'd2);
`endif
  // verilog_format: on

endmodule
