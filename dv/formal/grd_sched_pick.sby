[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions grd_pkg.sv grd_chan_pkg.sv grd_sched_pick.sv --top grd_sched_pick -G NUM_PORTS=2 -G CPE=4
read_slang grd_pkg.sv grd_chan_pkg.sv grd_sched_pick_props.sv top.sv --top top -G NUM_PORTS=2 -G CPE=4
prep -top top

[files]
rtl/grd_pkg.sv
rtl/chan/grd_chan_pkg.sv
rtl/chan/grd_sched_pick.sv
dv/formal/grd_sched_pick_props.sv

[file top.sv]
module top
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int CPE = 4,
    localparam int LOCAL_W = $clog2(CPE)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input logic [SMP_IDX_W-1:0] i_time,
    input logic i_gate_valid,
    input logic [BLK_IDX_W-1:0] i_gate_blk,
    input logic [CPE-1:0] i_run,
    input logic [CPE-1:0][BLK_IDX_W-1:0] i_next_blk,
    input logic [CPE-1:0][ PORT_W-1:0] i_run_port,
    input logic [CPE-1:0] i_hold,
    input logic [CPE-1:0][ 1:0] i_queue_count,
    input logic [CPE-1:0] i_queue_head_start,
    input logic [CPE-1:0][BLK_IDX_W-1:0] i_queue_head_blk,
    input logic [CPE-1:0][ PORT_W-1:0] i_shadow_port,
    input logic i_idle
);

  logic o_pick_valid;
  logic [ CPE-1:0] o_pick;
  logic [ LOCAL_W-1:0] o_pick_local;
  logic [NUM_PORTS-1:0][BLK_IDX_W-1:0] o_lim_blk;
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first: assume property (@(posedge i_clk) !first_r || !i_rst_n);

  grd_sched_pick u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_wr_index(i_wr_index),
      .i_time(i_time),
      .i_gate_valid(i_gate_valid),
      .i_gate_blk(i_gate_blk),
      .i_run(i_run),
      .i_next_blk(i_next_blk),
      .i_run_port(i_run_port),
      .i_hold(i_hold),
      .i_queue_count(i_queue_count),
      .i_queue_head_start(i_queue_head_start),
      .i_queue_head_blk(i_queue_head_blk),
      .i_shadow_port(i_shadow_port),
      .i_idle(i_idle),
      .o_pick_valid(o_pick_valid),
      .o_pick(o_pick),
      .o_pick_local(o_pick_local),
      .o_lim_blk(o_lim_blk)
  );

  grd_sched_pick_props #(
      .NUM_PORTS(NUM_PORTS),
      .CPE      (CPE)
  ) u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_wr_index(i_wr_index),
      .i_time(i_time),
      .i_gate_valid(i_gate_valid),
      .i_gate_blk(i_gate_blk),
      .i_run(i_run),
      .i_next_blk(i_next_blk),
      .i_run_port(i_run_port),
      .i_hold(i_hold),
      .i_queue_count(i_queue_count),
      .i_queue_head_start(i_queue_head_start),
      .i_queue_head_blk(i_queue_head_blk),
      .i_shadow_port(i_shadow_port),
      .i_idle(i_idle),
      .o_pick_valid(o_pick_valid),
      .o_pick(o_pick),
      .o_pick_local(o_pick_local),
      .o_lim_blk(o_lim_blk)
  );

endmodule
