[tasks]
room
passage
time
cover

[options]
room: mode prove
passage: mode prove
passage: depth 4
time: mode prove
time: depth 30
cover: mode cover
cover: depth 30

[engines]
room: abc pdr
passage: smtbmc bitwuzla
time: smtbmc yices
cover: smtbmc yices

[script]
read_slang --ignore-assertions grd_pkg.sv grd_ram_pkg.sv grd_ram_1r1w.sv grd_fifo.sv grd_meas_loop.sv grd_meas_merge.sv --top grd_meas_merge -G NUM_CHANNELS=2 -G NUM_ENGINES=2
read_slang grd_pkg.sv grd_meas_merge_props.sv top.sv --top top
prep -top top
flatten
connect -set u_props.i_queue_push u_dut.queue_push
connect -set u_props.i_queue_ready u_dut.queue_ready
connect -set u_props.i_note_push u_dut.note_push
connect -set u_props.i_note_valid u_dut.note_valid_r
memory_map
connect -set u_aids.i_queue0_count u_dut.g_queue[0].u_queue.count_r
connect -set u_aids.i_queue1_count u_dut.g_queue[1].u_queue.count_r
connect -set u_aids.i_queue0_read u_dut.g_queue[0].u_queue.rd_ptr_r
connect -set u_aids.i_queue1_read u_dut.g_queue[1].u_queue.rd_ptr_r
connect -set u_aids.i_queue0_write u_dut.g_queue[0].u_queue.wr_ptr_r
connect -set u_aids.i_queue1_write u_dut.g_queue[1].u_queue.wr_ptr_r
connect -set u_aids.i_queue0_entry0 u_dut.g_queue[0].u_queue.g_flops.mem_r[0]
connect -set u_aids.i_queue0_entry1 u_dut.g_queue[0].u_queue.g_flops.mem_r[1]
connect -set u_aids.i_queue0_entry2 u_dut.g_queue[0].u_queue.g_flops.mem_r[2]
connect -set u_aids.i_queue0_entry3 u_dut.g_queue[0].u_queue.g_flops.mem_r[3]
connect -set u_aids.i_queue1_entry0 u_dut.g_queue[1].u_queue.g_flops.mem_r[0]
connect -set u_aids.i_queue1_entry1 u_dut.g_queue[1].u_queue.g_flops.mem_r[1]
connect -set u_aids.i_queue1_entry2 u_dut.g_queue[1].u_queue.g_flops.mem_r[2]
connect -set u_aids.i_queue1_entry3 u_dut.g_queue[1].u_queue.g_flops.mem_r[3]
connect -set u_aids.i_note_valid u_dut.note_valid_r
connect -set u_aids.i_note u_dut.note_r
connect -set u_aids.i_stage_valid u_dut.stage_valid_r
connect -set u_aids.i_stage_token u_dut.stage_token_r
connect -set u_aids.i_out_valid u_dut.out_valid_r
connect -set u_aids.i_out_token u_dut.out_token_r
connect -set u_aids.i_look_request u_dut.u_loop_fields.look_r
connect -set u_aids.i_look_answer u_dut.look_valid
connect -set u_aids.i_track_key u_props.key_r
connect -set u_aids.i_track_held u_props.held_r
connect -set u_aids.i_track_kept u_props.kept_r
opt -fast
# The room task proves that no token meets a full queue or note register, and
# the other tasks take that as given. The passage task proves the aids along
# with a_passed_once, and the time task takes both as given. With its slot and
# channel picked freely, a_passed_once also covers a_passed_known.
room: chformal -remove top/u_props.a_passed_* top/u_props.g_track* top/u_aids.*
passage: chformal -assert2assume top/u_props.g_engine*.a_queue_room top/u_props.g_engine*.a_note_room
passage: chformal -remove top/u_props.a_passed_known top/u_props.g_track*.a_passed_in_time
time: chformal -assert2assume top/u_props.g_engine*.a_queue_room top/u_props.g_engine*.a_note_room
time: chformal -assert2assume top/u_aids.* top/u_props.g_track*.a_passed_once
time: chformal -remove top/u_props.a_passed_known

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
    parameter  int NUM_CHANNELS = 2,
    parameter  int NUM_ENGINES  = 2,
    localparam int KEY_W        = 1 + CH_W
) (
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic        [ NUM_ENGINES-1:0]                 i_token_valid,
    input meas_token_t [ NUM_ENGINES-1:0]                 i_token,
    input logic        [   MEAS_OPEN-1:0][SMP_IDX_W-1:0]  i_open_index,
    input logic                                           i_rec_valid,
    input dump_rec_t                                      i_rec,
    input logic        [NUM_CHANNELS-1:0]                 i_start,
    input logic        [ MEAS_FREE_W-1:0]                 i_free,
    input logic        [       KEY_W-1:0]                 i_track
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
      .NUM_ENGINES (NUM_ENGINES),
      .TRACKED     (1)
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
      .i_note_valid (),
      .i_track      (i_track)
  );

  // Proof aids, wired to the merge's registers after flattening
  grd_meas_merge_aids u_aids (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_queue0_count (),
      .i_queue1_count (),
      .i_queue0_read  (),
      .i_queue1_read  (),
      .i_queue0_write (),
      .i_queue1_write (),
      .i_queue0_entry0(),
      .i_queue0_entry1(),
      .i_queue0_entry2(),
      .i_queue0_entry3(),
      .i_queue1_entry0(),
      .i_queue1_entry1(),
      .i_queue1_entry2(),
      .i_queue1_entry3(),
      .i_note_valid   (),
      .i_note         (),
      .i_stage_valid  (),
      .i_stage_token  (),
      .i_out_valid    (),
      .i_out_token    (),
      .i_look_request (),
      .i_look_answer  (),
      .i_track_key    (),
      .i_track_held   (),
      .i_track_kept   ()
  );

endmodule

module grd_meas_merge_aids
  import grd_pkg::*;
#(
    parameter  int NUM_ENGINES = 2,
    localparam int DEPTH       = 4,
    localparam int KEY_W       = 1 + CH_W
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic        [2:0] i_queue0_count,
    input logic        [2:0] i_queue1_count,
    input logic        [1:0] i_queue0_read,
    input logic        [1:0] i_queue1_read,
    input logic        [1:0] i_queue0_write,
    input logic        [1:0] i_queue1_write,
    input meas_token_t       i_queue0_entry0,
    input meas_token_t       i_queue0_entry1,
    input meas_token_t       i_queue0_entry2,
    input meas_token_t       i_queue0_entry3,
    input meas_token_t       i_queue1_entry0,
    input meas_token_t       i_queue1_entry1,
    input meas_token_t       i_queue1_entry2,
    input meas_token_t       i_queue1_entry3,
    input logic        [1:0] i_note_valid,
    input meas_token_t [1:0] i_note,
    input logic        [2:0] i_stage_valid,
    input meas_token_t [2:0] i_stage_token,
    input logic              i_out_valid,
    input meas_token_t       i_out_token,
    input logic              i_look_request,
    input logic              i_look_answer,
    input logic  [KEY_W-1:0] i_track_key,
    input logic              i_track_held,
    input meas_token_t       i_track_kept
);

  logic        [NUM_ENGINES-1:0][      2:0] queue_count;
  logic        [NUM_ENGINES-1:0][      1:0] queue_read;
  logic        [NUM_ENGINES-1:0][      1:0] queue_write;
  meas_token_t [NUM_ENGINES-1:0][DEPTH-1:0] queue_entry;
  int                                       copies;
  logic                                     copies_kept;

  assign queue_count = {i_queue1_count, i_queue0_count};
  assign queue_read  = {i_queue1_read, i_queue0_read};
  assign queue_write = {i_queue1_write, i_queue0_write};
  assign queue_entry = {
    i_queue1_entry3, i_queue1_entry2, i_queue1_entry1, i_queue1_entry0,
    i_queue0_entry3, i_queue0_entry2, i_queue0_entry1, i_queue0_entry0
  };

  // Fields that must leave unchanged, as in the property module
  function automatic meas_token_t passage(meas_token_t token);
    meas_token_t kept;
    kept = token;
    if (token.snap) begin
      kept.loop_valid = 1'b0;
      kept.loop_word0 = '0;
      kept.rho        = '0;
    end
    return kept;
  endfunction

  function automatic logic tracked(meas_token_t token, logic [KEY_W-1:0] key);
    return {token.slot, token.ch} == key;
  endfunction

  // Copies of the tracked token inside, and whether each is unchanged
  always_comb begin
    copies = 0;
    copies_kept = 1'b1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (32'(2'(2'(i) - queue_read[e])) < 32'(queue_count[e])
            && tracked(queue_entry[e][i], i_track_key)) begin
          copies += 1;
          copies_kept &= passage(queue_entry[e][i]) == i_track_kept;
        end
      end
      if (i_note_valid[e] && tracked(i_note[e], i_track_key)) begin
        copies += 1;
        copies_kept &= passage(i_note[e]) == i_track_kept;
      end
    end
    for (int k = 0; k < 3; k++) begin
      if (i_stage_valid[k] && tracked(i_stage_token[k], i_track_key)) begin
        copies += 1;
        copies_kept &= passage(i_stage_token[k]) == i_track_kept;
      end
    end
    if (i_out_valid && tracked(i_out_token, i_track_key)) begin
      copies += 1;
      copies_kept &= passage(i_out_token) == i_track_kept;
    end
  end

  // Induction helpers: queue pointers agree with the counts, lookups follow
  // their snapshots, and the tracked token sits in exactly one place
  // verilog_format: off
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_queue
    a_count_range: assert property (@(posedge i_clk)
        !i_rst_n || queue_count[e] <= 3'(DEPTH));
    a_pointers: assert property (@(posedge i_clk)
        !i_rst_n || queue_write[e] == 2'(queue_read[e] + queue_count[e][1:0]));
  end
  a_look_request: assert property (@(posedge i_clk)
      !i_rst_n || i_look_request == (i_stage_valid[1] && i_stage_token[1].snap));
  a_look_answer: assert property (@(posedge i_clk)
      !i_rst_n || i_look_answer == (i_stage_valid[2] && i_stage_token[2].snap));
  a_copies: assert property (@(posedge i_clk)
      !i_rst_n || copies == int'(i_track_held));
  a_copies_kept: assert property (@(posedge i_clk)
      !i_rst_n || copies_kept);
  // verilog_format: on

endmodule
