[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions grd_pkg.sv grd_cmd_src.sv --top grd_cmd_src
read_slang grd_pkg.sv grd_cmd_src_props.sv top.sv --top top
prep -top top

[files]
rtl/grd_pkg.sv
rtl/host/grd_cmd_src.sv
dv/formal/grd_cmd_src_props.sv

[file top.sv]
module top
  import grd_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_handoff_valid,
    input cmd_t     i_handoff_cmd,
    input logic     i_ring_valid,
    input cmd_t     i_ring_cmd,
    input logic     i_cmd_ready,
    input cmd_rsp_t i_cmd_rsp,
    input logic [2:0] i_track
);

  logic     o_handoff_ready;
  cmd_rsp_t o_handoff_rsp;
  logic     o_ring_ready;
  cmd_rsp_t o_ring_rsp;
  logic     o_cmd_valid;
  cmd_t     o_cmd;
  logic     first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first: assume property (@(posedge i_clk) !first_r || !i_rst_n);

  grd_cmd_src u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_handoff_valid(i_handoff_valid),
      .o_handoff_ready(o_handoff_ready),
      .i_handoff_cmd  (i_handoff_cmd),
      .o_handoff_rsp  (o_handoff_rsp),
      .i_ring_valid   (i_ring_valid),
      .o_ring_ready   (o_ring_ready),
      .i_ring_cmd     (i_ring_cmd),
      .o_ring_rsp     (o_ring_rsp),
      .o_cmd_valid    (o_cmd_valid),
      .i_cmd_ready    (i_cmd_ready),
      .o_cmd          (o_cmd),
      .i_cmd_rsp      (i_cmd_rsp)
  );

  grd_cmd_src_props #(
      .CHECK_W(16)
  ) u_props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_handoff_valid(i_handoff_valid),
      .o_handoff_ready(o_handoff_ready),
      .i_handoff_cmd  (i_handoff_cmd),
      .o_handoff_rsp  (o_handoff_rsp),
      .i_ring_valid   (i_ring_valid),
      .o_ring_ready   (o_ring_ready),
      .i_ring_cmd     (i_ring_cmd),
      .o_ring_rsp     (o_ring_rsp),
      .o_cmd_valid    (o_cmd_valid),
      .i_cmd_ready    (i_cmd_ready),
      .o_cmd          (o_cmd),
      .i_cmd_rsp      (i_cmd_rsp),
      .i_track        (i_track)
  );

endmodule
