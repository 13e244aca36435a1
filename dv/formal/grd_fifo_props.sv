// Ordering, occupancy and progress of grd_fifo, seen at its ports
module grd_fifo_props #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CHECK_W = WIDTH,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1),
    localparam int TRACK_W = COUNT_WIDTH + 1,
    localparam int SHOW_LATENCY = WIDTH * DEPTH <= grd_ram_pkg::FLOP_MAX_BITS ? 0 : 1
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_valid,
    input logic                   o_ready,
    input logic [      WIDTH-1:0] i_data,
    input logic                   o_valid,
    input logic                   i_ready,
    input logic [      WIDTH-1:0] o_data,
    input logic [COUNT_WIDTH-1:0] o_count,
    input logic [    TRACK_W-1:0] i_track
);

  logic               push;
  logic               pop;
  logic [TRACK_W-1:0] held;
  logic [TRACK_W-1:0] pushed_r;
  logic [TRACK_W-1:0] popped_r;
  logic [TRACK_W-1:0] track_r;
  logic               tracked_r;
  logic [CHECK_W-1:0] tracked_data_r;
  logic [        1:0] wait_r;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;
  assign held = pushed_r - popped_r;

  // The tracked entry is the one pushed when the push count equals track_r.
  // The proof picks it freely through i_track during reset, so it stands for
  // every position in the stream, and simulation draws it at random.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
`ifdef SYNTHESIS
      track_r <= i_track;
`else
      track_r <= TRACK_W'($urandom);
`endif
    end
  end

  // Stream counts and the tracked entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r  <= '0;
      popped_r  <= '0;
      tracked_r <= 1'b0;
      wait_r    <= '0;
    end else begin
      pushed_r  <= pushed_r + TRACK_W'(push);
      popped_r  <= popped_r + TRACK_W'(pop);
      tracked_r <= (tracked_r && !(pop && popped_r == track_r)) || (push && pushed_r == track_r);
      wait_r    <= held != '0 && !o_valid ? wait_r + 2'd1 : 2'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push && pushed_r == track_r) begin
      tracked_data_r <= i_data[CHECK_W-1:0];
    end
  end

  // verilog_format: off
  a_order: assert property (@(posedge i_clk)
      !i_rst_n || !(pop && popped_r == track_r)
        || (tracked_r && o_data[CHECK_W-1:0] == tracked_data_r))
    else $error("%m: entry read out of order, lost or duplicated");
  a_no_phantom: assert property (@(posedge i_clk)
      !i_rst_n || !o_valid || held != '0)
    else $error("%m: entry shown that was never written");
  a_count: assert property (@(posedge i_clk)
      !i_rst_n || TRACK_W'(o_count) == held)
    else $error("%m: count differs from writes less reads");
  a_ready_room: assert property (@(posedge i_clk)
      !i_rst_n || o_ready == (held < TRACK_W'(DEPTH)))
    else $error("%m: write refused with room, or taken when full");
  a_shown: assert property (@(posedge i_clk)
      !i_rst_n || o_valid || held == '0 || wait_r != 2'(SHOW_LATENCY))
    else $error("%m: written entry not shown in time");

  c_full: cover property (@(posedge i_clk)
      i_rst_n && held == TRACK_W'(DEPTH) && i_valid);
  c_tracked_late: cover property (@(posedge i_clk)
      i_rst_n && pop && popped_r == track_r && track_r == TRACK_W'(DEPTH + 1));
  // verilog_format: on

endmodule
