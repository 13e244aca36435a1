// Measurement assembler: tic slots, member records and the closing record
//
// A tic that is measured takes one of two slots. Channel control reports the
// count of possible members at the tic's membership point and one token for
// each: a member's token is formatted into a record and queued for the
// measurement ring, and a withdrawal only counts. The oldest slot closes once
// all have delivered, whatever tokens arrive meanwhile. Its closing record is
// built from the slot and offered once the member records queued before the
// close have gone, so it follows them, and it is held back while the ring is
// full, where it would be lost. The slot stays taken until the writer has the
// closing record, and the queue has room for the member records of both
// slots, so no token ever finds it full.
module grd_meas
  import grd_pkg::*;
#(
    parameter int NUM_CHANNELS = SMALL_CHANNELS,
    parameter int QUEUE_DEPTH  = MEAS_OPEN * (NUM_CHANNELS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Time base and ring 1
    input logic                 i_tic,
    input logic [SMP_IDX_W-1:0] i_tic_index,
    input logic [         31:0] i_tic_count,
    input logic [SMP_IDX_W-1:0] i_time,
    input logic                 i_ring_enable,
    input logic                 i_ring_full,

    // Tics opened, as channel control needs them for membership
    output logic                                o_open_now,
    output logic                                o_open_slot,
    output logic [MEAS_OPEN-1:0]                o_open,
    output logic [MEAS_OPEN-1:0][SMP_IDX_W-1:0] o_open_index,

    // Membership and tokens from channel control
    input logic        [MEAS_OPEN-1:0]                   i_member_valid,
    input logic        [MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] i_member_count,
    input logic                                          i_token_valid,
    input meas_token_t                                   i_token,

    // Records to the measurement ring's writer
    output logic                                   o_rec_valid,
    input  logic                                   i_rec_ready,
    output logic [ MEAS_BEATS-1:0][AXI_DATA_W-1:0] o_rec,
    output logic                                   o_rec_drop,
    output logic [MEAS_FREE_W-1:0]                 o_free
);

  localparam int REC_W = MEAS_BEATS * AXI_DATA_W;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int FIFO_DEPTH = QUEUE_DEPTH - MEAS_OPEN;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int FREE_MAX = (1 << MEAS_FREE_W) - 1;

  // Slots
  logic [    MEAS_OPEN-1:0]                   open_r;
  logic [    MEAS_OPEN-1:0][   SMP_IDX_W-1:0] index_r;
  logic [    MEAS_OPEN-1:0][            31:0] count_r;
  logic [    MEAS_OPEN-1:0]                   known_r;
  logic [    MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] members_r;
  logic [    MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] snaps_r;
  logic [    MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] notes_r;
  logic [    MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] voids_r;
  logic [    MEAS_OPEN-1:0]                   written_r;
  logic                                       head_r;
  logic                                       tail_r;
  logic                                       release_r;
  logic [    MEAS_OPEN-1:0][FIFO_COUNT_W-1:0] ahead_r;
  logic [ MEAS_COUNT_W-1:0]                   skipped_r;
  logic [    MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] skipped_slot_r;

  // Tic intake and closing
  logic                                       late;
  logic [    MEAS_OPEN-1:0]                   same_block;
  logic                                       measure;
  logic                                       skip;
  logic [ MEAS_COUNT_W-1:0]                   delivered;
  logic                                       close_due;
  logic                                       close_push;
  logic                                       token_void;
  logic                                       token_push;

  // Record queue
  logic [   MEAS_BEATS-1:0][  AXI_DATA_W-1:0] token_rec;
  logic [   MEAS_BEATS-1:0][  AXI_DATA_W-1:0] close_rec;
  logic                                       queue_valid;
  logic                                       queue_ready;
  logic [        REC_W-1:0]                   queue_data;
  logic [        REC_W-1:0]                   queue_out;
  logic [ FIFO_COUNT_W-1:0]                   queue_count;
  logic                                       queue_head_valid;
  logic                                       queue_take;
  logic                                       close_ready;
  logic                                       close_hold;
  logic                                       close_taken;
  logic [    MEAS_OPEN-1:0]                   taken;
  logic [QUEUE_COUNT_W-1:0]                   free;
  logic                                       shown_r;

  // A tic is measured only while the time base has not passed it, so that
  // every stop after the tic comes after its slot is open. A channel takes
  // one snapshot per pass, so a second tic in the block of an open one is
  // skipped; its tokens would never come. Slots are taken and given back in
  // tic order, so the tail slot is the one to check.
  assign late  = i_time > i_tic_index;
  assign taken = open_r | written_r;
  always_comb begin
    for (int t = 0; t < MEAS_OPEN; t++) begin
      same_block[t] = open_r[t] && index_r[t][SMP_IDX_W-1:8] == i_tic_index[SMP_IDX_W-1:8];
    end
  end
  assign measure = i_tic && i_ring_enable && !late && !taken[tail_r] && !(|same_block);
  assign skip = i_tic && !measure;

  assign delivered = snaps_r[head_r] + notes_r[head_r] + voids_r[head_r];
  assign close_due = open_r[head_r] && known_r[head_r] && delivered == members_r[head_r];

  // A withdrawal makes no record. A token that arrives as the head slot
  // closes belongs to the other slot, and its record goes behind the close.
  assign token_void = !i_token.snap && i_token.reason == 3'd0;
  assign token_push = i_token_valid && !token_void && queue_ready;
  assign close_push = close_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r         <= '0;
      written_r      <= '0;
      known_r        <= '0;
      head_r         <= 1'b0;
      tail_r         <= 1'b0;
      release_r      <= 1'b0;
      ahead_r        <= '0;
      skipped_r      <= '0;
      skipped_slot_r <= '0;
    end else begin
      if (measure) begin
        open_r[tail_r]    <= 1'b1;
        known_r[tail_r]   <= 1'b0;
        snaps_r[tail_r]   <= '0;
        notes_r[tail_r]   <= '0;
        voids_r[tail_r]   <= '0;
        members_r[tail_r] <= '0;
        index_r[tail_r]   <= i_tic_index;
        count_r[tail_r]   <= i_tic_count;
        tail_r            <= !tail_r;
      end

      // Skipped tics belong to the next measured tic
      if (measure) begin
        skipped_slot_r[tail_r] <= skipped_r;
        skipped_r              <= '0;
      end else if (skip && skipped_r != '1) begin
        skipped_r <= skipped_r + 1'b1;
      end
      for (int t = 0; t < MEAS_OPEN; t++) begin
        if (i_member_valid[t]) begin
          known_r[t]   <= 1'b1;
          members_r[t] <= i_member_count[t];
        end
      end
      if (i_token_valid) begin
        if (i_token.snap) begin
          snaps_r[i_token.slot] <= snaps_r[i_token.slot] + 1'b1;
        end else if (token_void) begin
          voids_r[i_token.slot] <= voids_r[i_token.slot] + 1'b1;
        end else begin
          notes_r[i_token.slot] <= notes_r[i_token.slot] + 1'b1;
        end
      end
      if (close_push) begin
        open_r[head_r]    <= 1'b0;
        written_r[head_r] <= 1'b1;
        head_r            <= !head_r;
      end

      // Member records queued ahead of each closing record
      for (int t = 0; t < MEAS_OPEN; t++) begin
        if (close_push && head_r == 1'(t)) begin
          ahead_r[t] <= queue_count - FIFO_COUNT_W'(queue_take);
        end else if (queue_take && ahead_r[t] != '0) begin
          ahead_r[t] <= ahead_r[t] - 1'b1;
        end
      end

      // The writer has the closing record, so the slot is free again
      if (close_taken) begin
        written_r[release_r] <= 1'b0;
        release_r            <= !release_r;
      end
    end
  end

  // Member record
  always_comb begin
    token_rec = '0;
    token_rec[0][63:0] = index_r[i_token.slot];
    token_rec[0][95:64] = count_r[i_token.slot];
    token_rec[0][102:96] = i_token.ch;
    token_rec[0][104+MFLAG_SNAP] = i_token.snap;
    token_rec[0][104+MFLAG_NOTE] = !i_token.snap;
    token_rec[0][114:112] = i_token.snap ? 3'd0 : i_token.reason;
    if (i_token.snap) begin
      token_rec[0][104+MFLAG_LOOP] = i_token.loop_valid;
      token_rec[0][104+MFLAG_AV]   = i_token.loop_valid && i_token.loop_word0[13];
      token_rec[0][104+MFLAG_CL]   = i_token.loop_valid && i_token.loop_word0[11];
      token_rec[0][104+MFLAG_PL]   = i_token.loop_valid && i_token.loop_word0[10];
      token_rec[0][117:116]        = i_token.state.cfg_ver;
      token_rec[0][119:118]        = i_token.state.track;
      token_rec[1][61:0]           = {i_token.state.code_chip, i_token.state.code_phase};
      token_rec[1][95:64]          = i_token.state.epoch;
      token_rec[1][109:96]         = i_token.state.ovl_idx;
      token_rec[1][127:112]        = i_token.state.sc_count;
      token_rec[2][47:0]           = i_token.state.carr_phase;
      token_rec[2][79:48]          = i_token.state.carr_cycles;
      token_rec[2][127:80]         = i_token.state.carr_rate;
      token_rec[3][47:0]           = i_token.state.sc_phase;
      if (i_token.loop_valid) begin
        token_rec[3][63:48]  = i_token.loop_word0;
        token_rec[3][127:64] = i_token.rho;
      end
    end
  end

  // Closing record of the oldest slot still taken, which keeps its fields
  // until the writer has the record
  always_comb begin
    close_rec = '0;
    close_rec[0][63:0] = index_r[release_r];
    close_rec[0][95:64] = count_r[release_r];
    close_rec[0][102:96] = MEAS_CLOSE_CH;
    close_rec[0][104+MFLAG_CLOSE] = 1'b1;
    close_rec[1][7:0] = snaps_r[release_r] + notes_r[release_r];
    close_rec[1][15:8] = snaps_r[release_r];
    close_rec[1][23:16] = notes_r[release_r];
    close_rec[1][31:24] = skipped_slot_r[release_r];
  end

  // Member record queue; a member record that finds it full is dropped and
  // counted
  assign queue_valid = token_push;
  assign queue_data  = REC_W'(token_rec);

  grd_fifo #(
      .WIDTH(REC_W),
      .DEPTH(FIFO_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_valid),
      .o_ready(queue_ready),
      .i_data (queue_data),
      .o_valid(queue_head_valid),
      .i_ready(queue_take),
      .o_data (queue_out),
      .o_count(queue_count)
  );

  // The closing record goes out once the records ahead of it have gone, and
  // the queue waits behind it. It waits while the enabled ring is full, so
  // that software can always tell whether a tic is complete. Once offered it
  // stays offered.
  assign close_ready = written_r[release_r] && ahead_r[release_r] == '0;
  assign close_hold  = i_ring_full && i_ring_enable && !shown_r;
  assign o_rec_valid = close_ready ? !close_hold : queue_head_valid;
  assign queue_take  = !close_ready && queue_head_valid && i_rec_ready;
  assign close_taken = close_ready && !close_hold && i_rec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shown_r <= 1'b0;
    end else begin
      shown_r <= o_rec_valid && !i_rec_ready;
    end
  end

  assign o_rec = close_ready ? close_rec : queue_out;

  // Free entries, saturated at the width of o_free. A closing record counts
  // as one until the writer has it.
  assign free = QUEUE_COUNT_W'(QUEUE_DEPTH) - QUEUE_COUNT_W'(queue_count)
      - QUEUE_COUNT_W'($countones(written_r));
  assign o_free = 32'(free) > FREE_MAX ? MEAS_FREE_W'(FREE_MAX) : MEAS_FREE_W'(free);
  assign o_rec_drop = i_rst_n && i_token_valid && !token_void && !queue_ready;
  assign o_open_now = measure;
  assign o_open_slot = tail_r;
  assign o_open = open_r;
  assign o_open_index = index_r;

  // Assembler checks
  // verilog_format: off
  a_token_open: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token_valid |-> open_r[i_token.slot])
    else $error("%m: token for a tic that is not open");
  for (genvar t = 0; t < MEAS_OPEN; t++) begin : g_member_check
    a_member_open: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_member_valid[t] |-> open_r[t] && !known_r[t])
      else $error("%m: membership for a closed or known tic");
    a_member_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_member_valid[t] |-> 32'(i_member_count[t]) <= NUM_CHANNELS)
      else $error("%m: more possible members than channels");
  end
  a_token_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token_valid && known_r[i_token.slot] |->
      snaps_r[i_token.slot] + notes_r[i_token.slot] + voids_r[i_token.slot] <
          members_r[i_token.slot])
    else $error("%m: more tokens than possible members");
  a_note_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token_valid && !i_token.pass && !token_void |-> queue_ready)
    else $error("%m: note dropped at the record queue");
  a_member_kept: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token_valid && i_token.pass && !token_void |-> queue_ready)
    else $error("%m: member record of a pass dropped at the record queue");
  a_queue_slots: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(queue_count) <= $countones(taken) * NUM_CHANNELS)
    else $error("%m: record queue holds records of a free slot");
  a_slot_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      written_r[release_r] || !written_r[!release_r])
    else $error("%m: closing records written out of tic order");
  a_close_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_push |-> snaps_r[head_r] + notes_r[head_r] <= members_r[head_r])
    else $error("%m: tic closed with more members than were gathered");
  a_queue_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count <= FIFO_COUNT_W'(FIFO_DEPTH))
    else $error("%m: record queue count past its depth");
  for (genvar t = 0; t < MEAS_OPEN; t++) begin : g_close_check
    a_close_ahead: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        written_r[t] |-> ahead_r[t] <= queue_count)
      else $error("%m: closing record waits for more records than are queued");
  end
  a_close_after: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      written_r[!release_r] |-> ahead_r[!release_r] >= ahead_r[release_r])
    else $error("%m: closing record ahead of an earlier tic's");
  a_rec_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(o_rec))
    else $error("%m: record withdrawn before the writer took it");
  // verilog_format: on

endmodule
