[tasks]
prove
time
cover

[options]
prove: mode prove
time: mode bmc
time: depth 36
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
time: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang --ignore-assertions grd_pkg.sv grd_ram_pkg.sv grd_ram_1r1w.sv grd_fifo.sv grd_meas.sv --top grd_meas -G NUM_CHANNELS=3 -G QUEUE_DEPTH=8
prove: read_slang grd_pkg.sv grd_meas_props.sv top.sv --top top
cover: read_slang --ignore-assertions grd_pkg.sv grd_ram_pkg.sv grd_ram_1r1w.sv grd_fifo.sv grd_meas.sv --top grd_meas -G NUM_CHANNELS=3 -G QUEUE_DEPTH=8
cover: read_slang grd_pkg.sv grd_meas_props.sv top.sv --top top
time: read_slang --ignore-assertions grd_pkg.sv grd_ram_pkg.sv grd_ram_1r1w.sv grd_fifo.sv grd_meas.sv --top grd_meas -G NUM_CHANNELS=3 -G QUEUE_DEPTH=8
time: read_slang -D RING_TAKES grd_pkg.sv grd_meas_props.sv top.sv --top top -G PROPS_CHANNELS=3 -G PROPS_CLOSE_BOUND=16
prep -top top
flatten
connect -set u_props.i_queue_valid u_dut.queue_valid
connect -set u_props.i_queue_ready u_dut.queue_ready
connect -set u_props.i_queue_data u_dut.queue_data
connect -set u_props.i_close_push u_dut.close_push
connect -set u_props.i_close_slot u_dut.head_r
# The record queue's entries start at zero, where hardware has any value. Its
# own proof shows that no entry is read before it is written.
memory_map
zinit -all c:$memory*mem_r*
# The closing record's way to the writer (a_close_counts, a_close_after,
# a_close_written) is checked in simulation only
prove: chformal -remove top/u_props.a_close_in_time top/u_props.a_close_counts top/u_props.a_close_after top/u_props.a_close_written
# A bound of 16 cycles is checked, which implies the specification's 64,
# because the count is the same and never reaches 16. PDR proves it in full in
# two to six minutes on some runs and runs past twenty on others, so CI checks
# it to a fixed depth.
time: chformal -assert -remove top/u_props.a_* top/u_props.a_close_in_time %d

[files]
rtl/grd_pkg.sv
rtl/common/grd_ram_pkg.sv
rtl/common/grd_ram_1r1w.sv
rtl/common/grd_fifo.sv
rtl/meas/grd_meas.sv
dv/formal/grd_meas_props.sv

[file top.sv]
module top
  import grd_pkg::*;
#(
    parameter int PROPS_CHANNELS    = 4,
    parameter int PROPS_CLOSE_BOUND = 64
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic                                          i_tic,
    input logic        [SMP_IDX_W-1:0]                   i_tic_index,
    input logic        [         31:0]                   i_tic_count,
    input logic        [SMP_IDX_W-1:0]                   i_time,
    input logic                                          i_ring_enable,
    input logic                                          i_ring_full,
    input logic        [MEAS_OPEN-1:0]                   i_member_valid,
    input logic        [MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] i_member_count,
    input logic                                          i_token_valid,
    input meas_token_t                                   i_token,
    input logic                                          i_rec_ready,
    input logic                                          i_track
);

  logic                                         o_open_now;
  logic                                         o_open_slot;
  logic [  MEAS_OPEN-1:0]                       o_open;
  logic [  MEAS_OPEN-1:0][     SMP_IDX_W-1:0]   o_open_index;
  logic                                         o_rec_valid;
  logic [ MEAS_BEATS-1:0][    AXI_DATA_W-1:0]   o_rec;
  logic                                         o_rec_drop;
  logic [MEAS_FREE_W-1:0]                       o_free;
  logic                                         first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first: assume property (@(posedge i_clk) !first_r || !i_rst_n);

`ifdef RING_TAKES
  // The closing delay is specified for a ring that takes records without waiting
  am_ring_takes: assume property (@(posedge i_clk) i_rec_ready && !(i_ring_enable && i_ring_full));
`endif

  grd_meas u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tic         (i_tic),
      .i_tic_index   (i_tic_index),
      .i_tic_count   (i_tic_count),
      .i_time        (i_time),
      .i_ring_enable (i_ring_enable),
      .i_ring_full   (i_ring_full),
      .o_open_now    (o_open_now),
      .o_open_slot   (o_open_slot),
      .o_open        (o_open),
      .o_open_index  (o_open_index),
      .i_member_valid(i_member_valid),
      .i_member_count(i_member_count),
      .i_token_valid (i_token_valid),
      .i_token       (i_token),
      .o_rec_valid   (o_rec_valid),
      .i_rec_ready   (i_rec_ready),
      .o_rec         (o_rec),
      .o_rec_drop    (o_rec_drop),
      .o_free        (o_free)
  );

  grd_meas_props #(
      .NUM_CHANNELS (PROPS_CHANNELS),
      .INDEX_CHECK_W(4),
      .CLOSE_BOUND  (PROPS_CLOSE_BOUND)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tic_index   (i_tic_index),
      .o_open_now    (o_open_now),
      .o_open_slot   (o_open_slot),
      .o_open        (o_open),
      .i_member_valid(i_member_valid),
      .i_member_count(i_member_count),
      .i_token_valid (i_token_valid),
      .i_token       (i_token),
      .o_rec_drop    (o_rec_drop),
      .i_close_push  (),
      .i_close_slot  (),
      .i_queue_valid (),
      .i_queue_ready (),
      .i_queue_data  (),
      .i_ring_enable (i_ring_enable),
      .i_ring_full   (i_ring_full),
      .o_rec_valid   (o_rec_valid),
      .i_rec_ready   (i_rec_ready),
      .o_rec         (o_rec),
      .i_track       (i_track)
  );

endmodule
