[tasks]
prove
room
cover

[options]
prove: mode prove
room: mode prove
room: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
room: smtbmc yices
cover: smtbmc yices

# PDR does not settle the room properties, which are pointer arithmetic, so
# they are proved by induction over four steps, taking the record accounting
# proved by PDR as given. Writes after a size change are checked in simulation
# only.
[script]
read_slang --ignore-assertions grd_pkg.sv grd_ring_writer.sv --top grd_ring_writer -G BEATS=4 -G MAX_OUTSTANDING=2
read_slang grd_pkg.sv grd_ring_writer_props.sv top.sv --top top
prep -top top
flatten
connect -set u_props.i_issue_ptr u_dut.issue_ptr_r
connect -set u_props.i_owed u_dut.owed_r
connect -set u_props.i_ignore u_dut.ignore_r
chformal -remove top/u_props.a_room_later
prove: chformal -remove top/u_props.a_room*
room: chformal -assert2assume top/u_props.a_one_aw top/u_props.a_one_w top/u_props.a_burst_beats

[files]
rtl/grd_pkg.sv
rtl/host/grd_ring_writer.sv
dv/formal/grd_ring_writer_props.sv

[file top.sv]
module top
  import grd_pkg::*;
#(
    parameter int BEATS = 4
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input ring_cfg_t                         i_cfg,
    input logic                              i_clear,
    input logic                              i_rec_valid,
    input logic [BEATS-1:0][AXI_DATA_W-1:0]  i_rec,
    input logic                              i_aw_ready,
    input logic                              i_w_ready,
    input logic                              i_b_valid,
    input logic [1:0]                        i_b_resp
);

  logic                  o_rec_ready;
  logic                  o_req;
  logic                  o_aw_valid;
  logic [AXI_ADDR_W-1:0] o_aw_addr;
  logic                  o_w_valid;
  logic [AXI_DATA_W-1:0] o_w_data;
  logic                  o_w_last;
  ring_status_t          o_status;
  logic                  o_full;
  logic [1:0]            o_resp;
  logic                  o_evt_thresh;
  logic                  o_evt_stop;
  logic                  first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first: assume property (@(posedge i_clk) !first_r || !i_rst_n);

  grd_ring_writer u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_clear     (i_clear),
      .i_rec_valid (i_rec_valid),
      .o_rec_ready (o_rec_ready),
      .i_rec       (i_rec),
      .o_req       (o_req),
      .o_aw_valid  (o_aw_valid),
      .i_aw_ready  (i_aw_ready),
      .o_aw_addr   (o_aw_addr),
      .o_w_valid   (o_w_valid),
      .i_w_ready   (i_w_ready),
      .o_w_data    (o_w_data),
      .o_w_last    (o_w_last),
      .i_b_valid   (i_b_valid),
      .i_b_resp    (i_b_resp),
      .o_status    (o_status),
      .o_full      (o_full),
      .o_resp      (o_resp),
      .o_evt_thresh(o_evt_thresh),
      .o_evt_stop  (o_evt_stop)
  );

  grd_ring_writer_props #(
      .BEATS          (BEATS),
      .MAX_OUTSTANDING(2),
      .OWED_W         (2)
  ) u_props (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_clear    (i_clear),
      .i_rec_valid(i_rec_valid),
      .o_rec_ready(o_rec_ready),
      .o_aw_valid (o_aw_valid),
      .i_aw_ready (i_aw_ready),
      .o_aw_addr  (o_aw_addr),
      .o_w_valid  (o_w_valid),
      .i_w_ready  (i_w_ready),
      .o_w_last   (o_w_last),
      .i_b_valid  (i_b_valid),
      .i_b_resp   (i_b_resp),
      .o_status   (o_status),
      .o_full     (o_full),
      .i_issue_ptr(),
      .i_owed     (),
      .i_ignore   ()
  );

endmodule
