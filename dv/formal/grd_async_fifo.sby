[tasks]
prove
bmc
cover

# Each step of the global formal clock is one edge of either clock. PDR
# closes the proof at two entries of one bit in about four minutes. At four
# entries it did not finish, so that size is checked to a bound.
[options]
multiclock on
prove: mode prove
bmc: mode bmc
bmc: depth 44
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: smtbmc boolector
cover: smtbmc boolector

[script]
prove: read_slang --ignore-assertions grd_ram_pkg.sv grd_sync.sv grd_async_fifo_link.sv grd_async_fifo.sv --top grd_async_fifo -G WIDTH=1 -G DEPTH_LOG2=1
prove: read_slang grd_async_fifo_props.sv top.sv --top top -G WIDTH=1 -G DEPTH_LOG2=1
bmc: read_slang --ignore-assertions grd_ram_pkg.sv grd_sync.sv grd_async_fifo_link.sv grd_async_fifo.sv --top grd_async_fifo -G WIDTH=2 -G DEPTH_LOG2=2
cover: read_slang --ignore-assertions grd_ram_pkg.sv grd_sync.sv grd_async_fifo_link.sv grd_async_fifo.sv --top grd_async_fifo -G WIDTH=2 -G DEPTH_LOG2=2
bmc: read_slang grd_async_fifo_props.sv top.sv --top top -G WIDTH=2 -G DEPTH_LOG2=2
cover: read_slang grd_async_fifo_props.sv top.sv --top top -G WIDTH=2 -G DEPTH_LOG2=2
prep -top top

[files]
rtl/common/grd_ram_pkg.sv
rtl/common/grd_sync.sv
rtl/common/grd_async_fifo_link.sv
rtl/common/grd_async_fifo.sv
dv/formal/grd_async_fifo_props.sv

[file top.sv]
module top #(
    parameter int WIDTH = 8,
    parameter int DEPTH_LOG2 = 4
) (
    input logic                  i_wr_clk,
    input logic                  i_wr_rst_n,
    input logic                  i_wr_valid,
    input logic [     WIDTH-1:0] i_wr_data,
    input logic                  i_rd_clk,
    input logic                  i_rd_rst_n,
    input logic                  i_rd_ready,
    input logic [DEPTH_LOG2+1:0] i_track
);

  logic             o_wr_ready;
  logic             o_wr_peer_down;
  logic             o_rd_valid;
  logic [WIDTH-1:0] o_rd_data;
  logic             o_rd_peer_down;
  logic             wr_first_r = 1'b1;
  logic             rd_first_r = 1'b1;

  always_ff @(posedge i_wr_clk) wr_first_r <= 1'b0;
  always_ff @(posedge i_rd_clk) rd_first_r <= 1'b0;

  am_wr_reset_first: assume property (@(posedge i_wr_clk) !wr_first_r || !i_wr_rst_n);
  am_rd_reset_first: assume property (@(posedge i_rd_clk) !rd_first_r || !i_rd_rst_n);

  // Power-on resets overlap: neither side leaves its first reset before the
  // other side has been clocked in reset, since a side that was never reset
  // shows the other side arbitrary pointers.
  am_wr_waits: assume property (@(posedge i_wr_clk) !rd_first_r || !i_wr_rst_n);
  am_rd_waits: assume property (@(posedge i_rd_clk) !wr_first_r || !i_rd_rst_n);

  grd_async_fifo u_dut (
      .i_wr_clk      (i_wr_clk),
      .i_wr_rst_n    (i_wr_rst_n),
      .i_wr_valid    (i_wr_valid),
      .o_wr_ready    (o_wr_ready),
      .i_wr_data     (i_wr_data),
      .o_wr_peer_down(o_wr_peer_down),
      .i_rd_clk      (i_rd_clk),
      .i_rd_rst_n    (i_rd_rst_n),
      .o_rd_valid    (o_rd_valid),
      .i_rd_ready    (i_rd_ready),
      .o_rd_data     (o_rd_data),
      .o_rd_peer_down(o_rd_peer_down)
  );

  grd_async_fifo_props #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_props (
      .i_wr_clk      (i_wr_clk),
      .i_wr_rst_n    (i_wr_rst_n),
      .i_wr_valid    (i_wr_valid),
      .o_wr_ready    (o_wr_ready),
      .i_wr_data     (i_wr_data),
      .o_wr_peer_down(o_wr_peer_down),
      .i_rd_clk      (i_rd_clk),
      .i_rd_rst_n    (i_rd_rst_n),
      .o_rd_valid    (o_rd_valid),
      .i_rd_ready    (i_rd_ready),
      .o_rd_data     (o_rd_data),
      .o_rd_peer_down(o_rd_peer_down),
      .i_track       (i_track)
  );

endmodule
