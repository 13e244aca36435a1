[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 32

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions grd_pkg.sv grd_chan_pkg.sv grd_sched_pick.sv grd_sched_build.sv grd_sched_tokens.sv grd_sched.sv --top grd_sched -G NUM_PORTS=2 -G NUM_CHANNELS=2 -G NUM_ENGINES=1
read_slang grd_pkg.sv grd_sched_props.sv top.sv --top top -G NUM_PORTS=2
prep -top top

[files]
rtl/grd_pkg.sv
rtl/chan/grd_chan_pkg.sv
rtl/chan/grd_sched_pick.sv
rtl/chan/grd_sched_build.sv
rtl/chan/grd_sched_tokens.sv
rtl/chan/grd_sched.sv
dv/formal/grd_sched_props.sv

# Inputs that the property module does not watch are free in the proof
[file top.sv]
module top
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int CPE = 2,
    parameter int LOCAL_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input logic [NUM_PORTS-1:0] i_port_up,
    input logic [NUM_PORTS-1:0] i_port_down,
    input logic [NUM_PORTS-1:0] i_port_settled,
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_up_index,
    input logic [SMP_IDX_W-1:0] i_time,
    input logic i_pass_ready,
    input logic i_done_valid,
    input pass_out_t i_done,
    input logic i_upd_valid,
    input logic [LOCAL_W-1:0] i_upd_ch,
    input logic i_upd_stop,
    input logic i_ctx_rd_gnt,
    input chan_ctx_t i_ctx_rdata,
    input logic i_upd_rd_gnt,
    input loop_upd_t i_upd_rdata,
    input logic i_active_rd_gnt,
    input chan_cfg_t i_active_rdata,
    input logic i_active_wr_gnt,
    input logic i_shadow_rd_gnt,
    input chan_cfg_t i_shadow_rdata,
    input logic [CPE-1:0] i_frozen,
    input logic [CPE-1:0] i_copy_pend,
    input logic [CPE-1:0][SMP_IDX_W-1:0] i_commit_tic,
    input logic [CPE-1:0][PORT_W-1:0] i_shadow_port,
    input logic [CPE-1:0] i_stop_cfg,
    input logic [CPE-1:0][1:0] i_queue_count,
    input logic [CPE-1:0] i_queue_head_start,
    input logic [CPE-1:0][BLK_IDX_W-1:0] i_queue_head_blk,
    input cmd_t i_queue_rdata,
    input logic [CPE-1:0] i_stop_host,
    input logic [CPE-1:0] i_overrun_clr,
    input logic i_gate_valid,
    input logic [BLK_IDX_W-1:0] i_gate_blk,
    input logic [MEAS_OPEN-1:0] i_member_open,
    input logic [MEAS_OPEN-1:0] i_member_pending,
    input logic [MEAS_OPEN-1:0] i_member_point,
    input logic [MEAS_OPEN-1:0] i_tic_passed,
    input logic [MEAS_OPEN-1:0][BLK_IDX_W-1:0] i_snap_blk,
    input logic [MEAS_OPEN-1:0][MEAS_VEC_W-1:0] i_snap_vec,
    input logic i_token_room
);

  logic o_pass_valid;
  pass_in_t o_pass;
  logic o_ctx_rd_req;
  logic [LOCAL_W-1:0] o_ctx_rd_ch;
  logic o_ctx_wr;
  logic [LOCAL_W-1:0] o_ctx_wr_ch;
  chan_ctx_t o_ctx_wdata;
  logic o_upd_rd_req;
  logic [LOCAL_W-1:0] o_upd_rd_ch;
  logic o_active_rd_req;
  logic [LOCAL_W-1:0] o_active_rd_ch;
  logic o_active_wr_req;
  logic [LOCAL_W-1:0] o_active_wr_ch;
  chan_cfg_t o_active_wdata;
  logic o_shadow_rd_req;
  logic [LOCAL_W-1:0] o_shadow_rd_ch;
  logic o_copy_req;
  logic [LOCAL_W-1:0] o_copy_ch;
  logic o_queue_rd;
  logic [LOCAL_W-1:0] o_queue_rd_ch;
  logic [CPE-1:0] o_flush;
  logic [CPE-1:0] o_run;
  logic [CPE-1:0] o_run_view;
  logic [CPE-1:0] o_stopped;
  logic [CPE-1:0][PORT_W-1:0] o_run_port;
  logic [CPE-1:0][2:0] o_stop_reason;
  logic [CPE-1:0] o_overrun;
  logic [CPE-1:0][1:0] o_cfg_ver;
  logic [CPE-1:0][EPOCH_W-1:0] o_epoch;
  logic [CPE-1:0][31:0] o_dumps;
  logic [CPE-1:0][31:0] o_block_lo;
  logic [MEAS_OPEN-1:0] o_member_valid;
  logic [MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] o_member_count;
  logic o_token_valid;
  meas_token_t o_token;
  logic [CPE-1:0] o_start;
  logic o_evt_overrun;
  logic o_evt_cfg_error;
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first :
  assume property (@(posedge i_clk) !first_r || !i_rst_n);

  // Both channels running, each on its own port, when a pass is taken
  c_two_ports :
  cover property (@(posedge i_clk) i_rst_n && o_pass_valid && i_pass_ready && &o_run &&
                  o_run_port[0] != o_run_port[1] && 32'(o_run_port[0]) < NUM_PORTS &&
                  32'(o_run_port[1]) < NUM_PORTS);

  grd_sched u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_index        (i_wr_index),
      .i_port_up         (i_port_up),
      .i_port_down       (i_port_down),
      .i_port_settled    (i_port_settled),
      .i_up_index        (i_up_index),
      .i_time            (i_time),
      .o_pass_valid      (o_pass_valid),
      .i_pass_ready      (i_pass_ready),
      .o_pass            (o_pass),
      .i_done_valid      (i_done_valid),
      .i_done            (i_done),
      .i_upd_valid       (i_upd_valid),
      .i_upd_ch          (i_upd_ch),
      .i_upd_stop        (i_upd_stop),
      .o_ctx_rd_req      (o_ctx_rd_req),
      .o_ctx_rd_ch       (o_ctx_rd_ch),
      .i_ctx_rd_gnt      (i_ctx_rd_gnt),
      .i_ctx_rdata       (i_ctx_rdata),
      .o_ctx_wr          (o_ctx_wr),
      .o_ctx_wr_ch       (o_ctx_wr_ch),
      .o_ctx_wdata       (o_ctx_wdata),
      .o_upd_rd_req      (o_upd_rd_req),
      .o_upd_rd_ch       (o_upd_rd_ch),
      .i_upd_rd_gnt      (i_upd_rd_gnt),
      .i_upd_rdata       (i_upd_rdata),
      .o_active_rd_req   (o_active_rd_req),
      .o_active_rd_ch    (o_active_rd_ch),
      .i_active_rd_gnt   (i_active_rd_gnt),
      .i_active_rdata    (i_active_rdata),
      .o_active_wr_req   (o_active_wr_req),
      .o_active_wr_ch    (o_active_wr_ch),
      .o_active_wdata    (o_active_wdata),
      .i_active_wr_gnt   (i_active_wr_gnt),
      .o_shadow_rd_req   (o_shadow_rd_req),
      .o_shadow_rd_ch    (o_shadow_rd_ch),
      .i_shadow_rd_gnt   (i_shadow_rd_gnt),
      .i_shadow_rdata    (i_shadow_rdata),
      .o_copy_req        (o_copy_req),
      .o_copy_ch         (o_copy_ch),
      .i_frozen          (i_frozen),
      .i_copy_pend       (i_copy_pend),
      .i_commit_tic      (i_commit_tic),
      .i_shadow_port     (i_shadow_port),
      .i_stop_cfg        (i_stop_cfg),
      .i_queue_count     (i_queue_count),
      .i_queue_head_start(i_queue_head_start),
      .i_queue_head_blk  (i_queue_head_blk),
      .o_queue_rd        (o_queue_rd),
      .o_queue_rd_ch     (o_queue_rd_ch),
      .i_queue_rdata     (i_queue_rdata),
      .i_stop_host       (i_stop_host),
      .o_flush           (o_flush),
      .o_run             (o_run),
      .o_run_view        (o_run_view),
      .o_stopped         (o_stopped),
      .o_run_port        (o_run_port),
      .o_stop_reason     (o_stop_reason),
      .o_overrun         (o_overrun),
      .i_overrun_clr     (i_overrun_clr),
      .o_cfg_ver         (o_cfg_ver),
      .o_epoch           (o_epoch),
      .o_dumps           (o_dumps),
      .o_block_lo        (o_block_lo),
      .i_gate_valid      (i_gate_valid),
      .i_gate_blk        (i_gate_blk),
      .i_member_open     (i_member_open),
      .i_member_pending  (i_member_pending),
      .i_member_point    (i_member_point),
      .i_tic_passed      (i_tic_passed),
      .i_snap_blk        (i_snap_blk),
      .i_snap_vec        (i_snap_vec),
      .o_member_valid    (o_member_valid),
      .o_member_count    (o_member_count),
      .o_token_valid     (o_token_valid),
      .o_token           (o_token),
      .i_token_room      (i_token_room),
      .o_start           (o_start),
      .o_evt_overrun     (o_evt_overrun),
      .o_evt_cfg_error   (o_evt_cfg_error)
  );

  grd_sched_props #(
      .NUM_CHANNELS(CPE),
      .NUM_ENGINES (1)
  ) u_props (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_pass_valid(o_pass_valid),
      .i_pass_ready(i_pass_ready),
      .o_pass      (o_pass),
      .i_done_valid(i_done_valid),
      .i_done      (i_done),
      .i_upd_valid (i_upd_valid),
      .i_upd_ch    (i_upd_ch),
      .o_ctx_rd_req(o_ctx_rd_req),
      .o_ctx_rd_ch (o_ctx_rd_ch),
      .i_ctx_rd_gnt(i_ctx_rd_gnt)
  );

endmodule
