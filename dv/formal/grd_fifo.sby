[tasks]
flops prove
flops_cover flops cover
ram prove
ram_cover ram cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
flops: read_slang --ignore-assertions grd_ram_pkg.sv grd_ram_1r1w.sv grd_fifo.sv --top grd_fifo -G WIDTH=3 -G DEPTH=3
ram: read_slang --ignore-assertions -f macros.f grd_ram_pkg.sv grd_ram_macro_1r1w.sv grd_ram_1r1w.sv grd_fifo.sv --top grd_fifo -G WIDTH=820 -G DEPTH=5
flops: read_slang grd_ram_pkg.sv grd_fifo_props.sv top.sv --top top -G WIDTH=3 -G DEPTH=3 -G CHECK_W=3
ram: read_slang grd_ram_pkg.sv grd_fifo_props.sv top.sv --top top -G WIDTH=820 -G DEPTH=5 -G CHECK_W=1
prep -top top
memory_map
opt -fast

[files]
rtl/common/grd_ram_pkg.sv
rtl/common/grd_ram_1r1w.sv
rtl/common/grd_ram_macro_1r1w.sv
rtl/common/grd_fifo.sv
rtl/macros/grd_sim_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
dv/formal/grd_fifo_props.sv

[file macros.f]
grd_sim_ram_1r1w.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv

[file top.sv]
module top #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int CHECK_W = WIDTH,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic [COUNT_WIDTH:0] i_track
);

  logic                   o_ready;
  logic                   o_valid;
  logic [      WIDTH-1:0] o_data;
  logic [COUNT_WIDTH-1:0] o_count;
  logic                   first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first: assume property (@(posedge i_clk) !first_r || !i_rst_n);

  grd_fifo u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  grd_fifo_props #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .CHECK_W(CHECK_W)
  ) u_props (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count),
      .i_track(i_track)
  );

endmodule
