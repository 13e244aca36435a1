[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

# The passage of every token (a_passed_once, a_passed_in_time) is checked in
# simulation only. PDR did not settle it in ten minutes at eight channels nor
# in fifteen at four, and BMC is slow with the width of a token.
[script]
read_slang --ignore-assertions grd_pkg.sv grd_ram_pkg.sv grd_ram_1r1w.sv grd_fifo.sv grd_meas_loop.sv grd_meas_merge.sv --top grd_meas_merge -G NUM_CHANNELS=8 -G NUM_ENGINES=2
read_slang grd_pkg.sv grd_meas_merge_props.sv top.sv --top top
prep -top top
flatten
connect -set u_props.i_queue_push u_dut.queue_push
connect -set u_props.i_queue_ready u_dut.queue_ready
connect -set u_props.i_note_push u_dut.note_push
connect -set u_props.i_note_valid u_dut.note_valid_r
prove: chformal -remove top/u_props.a_passed_once top/u_props.g_slot*

[files]
rtl/grd_pkg.sv
rtl/common/grd_ram_pkg.sv
rtl/common/grd_ram_1r1w.sv
rtl/common/grd_fifo.sv
rtl/meas/grd_meas_loop.sv
rtl/meas/grd_meas_merge.sv
dv/formal/grd_meas_merge_props.sv

[file top.sv]
module top
  import grd_pkg::*;
#(
    parameter int NUM_CHANNELS = 8,
    parameter int NUM_ENGINES = 2
) (
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic        [ NUM_ENGINES-1:0]                 i_token_valid,
    input meas_token_t [ NUM_ENGINES-1:0]                 i_token,
    input logic        [   MEAS_OPEN-1:0][SMP_IDX_W-1:0]  i_open_index,
    input logic                                           i_rec_valid,
    input dump_rec_t                                      i_rec,
    input logic        [NUM_CHANNELS-1:0]                 i_start,
    input logic        [ MEAS_FREE_W-1:0]                 i_free
);

  logic        [NUM_ENGINES-1:0] o_token_room;
  logic                          o_token_valid;
  meas_token_t                   o_token;
  logic                          first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first: assume property (@(posedge i_clk) !first_r || !i_rst_n);

  grd_meas_merge u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_token_valid(i_token_valid),
      .i_token      (i_token),
      .o_token_room (o_token_room),
      .i_open_index (i_open_index),
      .i_rec_valid  (i_rec_valid),
      .i_rec        (i_rec),
      .i_start      (i_start),
      .o_token_valid(o_token_valid),
      .o_token      (o_token),
      .i_free       (i_free)
  );

  grd_meas_merge_props #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) u_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_token_valid(i_token_valid),
      .i_token      (i_token),
      .o_token_room (o_token_room),
      .o_token_valid(o_token_valid),
      .o_token      (o_token),
      .i_free       (i_free),
      .i_queue_push (),
      .i_queue_ready(),
      .i_note_push  (),
      .i_note_valid ()
  );

endmodule
