// Tic closing of grd_meas: every token counted once, and each measured tic
// closed once, after all its tokens, and its closing record written after its
// member records and in tic order. Member records are seen as they enter the
// record queue, whose order the grd_fifo proof covers, and closing records as
// the slot closes and as the writer takes them.
module grd_meas_props
  import grd_pkg::*;
#(
    parameter  int NUM_CHANNELS  = SMALL_CHANNELS,
    parameter  int INDEX_CHECK_W = SMP_IDX_W,
    parameter  int CLOSE_BOUND   = 64,
    localparam int CH_CHECK_W    = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1,
    localparam int MEMBER_W      = $clog2(NUM_CHANNELS + 1),
    localparam int PENDING_W     = 5,
    localparam int QUEUE_COUNT_W = $clog2(MEAS_OPEN * (NUM_CHANNELS + 1) + 1),
    localparam int WAIT_W        = $clog2(CLOSE_BOUND + 1)
) (
    input logic                                           i_clk,
    input logic                                           i_rst_n,
    input logic        [ SMP_IDX_W-1:0]                   i_tic_index,
    input logic                                           o_open_now,
    input logic                                           o_open_slot,
    input logic        [ MEAS_OPEN-1:0]                   o_open,
    input logic        [ MEAS_OPEN-1:0]                   i_member_valid,
    input logic        [ MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] i_member_count,
    input logic                                           i_token_valid,
    input meas_token_t                                    i_token,
    input logic                                           o_rec_drop,
    input logic                                           i_close_push,
    input logic                                           i_close_slot,
    input logic                                           i_queue_valid,
    input logic                                           i_queue_ready,
    input logic        [MEAS_BEATS-1:0][  AXI_DATA_W-1:0] i_queue_data,
    input logic                                           i_ring_enable,
    input logic                                           i_ring_full,
    input logic                                           o_rec_valid,
    input logic                                           i_rec_ready,
    input logic        [MEAS_BEATS-1:0][  AXI_DATA_W-1:0] o_rec,
    input logic                                           i_track
);

  // Fields of the member records queued and of the records written
  logic                                       rec_take;
  logic [   CH_CHECK_W-1:0]                   rec_ch;
  logic [INDEX_CHECK_W-1:0]                   rec_index;
  logic                                       rec_snap;
  logic                                       rec_note;
  logic [              2:0]                   rec_reason;
  logic                                       out_take;
  logic                                       out_close;
  logic [INDEX_CHECK_W-1:0]                   out_index;
  logic [     MEMBER_W-1:0]                   out_members;
  logic [     MEMBER_W-1:0]                   out_snaps;
  logic [     MEMBER_W-1:0]                   out_notes;
  logic [   CH_CHECK_W-1:0]                   token_ch;
  logic                                       token_void;

  // Tokens of each open slot, as channel control delivers them
  logic [    MEAS_OPEN-1:0]                   known_r;
  logic [    MEAS_OPEN-1:0][    MEMBER_W-1:0] count_r;
  logic [    MEAS_OPEN-1:0][NUM_CHANNELS-1:0] given_r;
  logic [    MEAS_OPEN-1:0][NUM_CHANNELS-1:0] given_now;
  logic [    PENDING_W-1:0]                   pending_r;
  logic [INDEX_CHECK_W-1:0]                   sequence_r;

  // The tracked tic, from its opening until the writer takes its closing
  // record
  logic                                       track_r;
  logic                                       t_open_r;
  logic                                       t_slot_r;
  logic [INDEX_CHECK_W-1:0]                   t_index_r;
  logic                                       t_older_r;
  logic [    PENDING_W-1:0]                   t_ahead_r;
  logic                                       t_known_r;
  logic [     MEMBER_W-1:0]                   t_count_r;
  logic [ NUM_CHANNELS-1:0]                   t_given_r;
  logic [     MEMBER_W-1:0]                   t_snaps_r;
  logic [     MEMBER_W-1:0]                   t_notes_r;
  logic                                       t_dropped_r;
  logic                                       t_token;
  logic                                       t_rec_member;
  logic                                       t_closing;

  // The tracked tic's closing record, from the close until the writer takes
  // it, with the member records and closing records queued ahead of it
  logic [QUEUE_COUNT_W-1:0]                   queued_r;
  logic [    PENDING_W-1:0]                   unwritten_r;
  logic                                       out_member;
  logic                                       w_track_r;
  logic [INDEX_CHECK_W-1:0]                   w_index_r;
  logic [     MEMBER_W-1:0]                   w_snaps_r;
  logic [     MEMBER_W-1:0]                   w_notes_r;
  logic [QUEUE_COUNT_W-1:0]                   w_records_r;
  logic [    PENDING_W-1:0]                   w_closes_r;
  logic                                       w_out;
  logic                                       t_complete;
  logic                                       pick;

  // Wait of each slot's closing record once it is due
  logic [    MEAS_OPEN-1:0]                   held_r;
  logic                                       oldest_r;
  logic [    MEAS_OPEN-1:0]                   due;
  logic                                       offered;
  logic [    MEAS_OPEN-1:0][      WAIT_W-1:0] wait_r;
  logic                                       flowing;
  logic                                       settled_r;

  assign rec_take     = i_queue_valid && i_queue_ready;
  assign rec_ch       = i_queue_data[0][96+:CH_CHECK_W];
  assign rec_index    = i_queue_data[0][INDEX_CHECK_W-1:0];
  assign rec_snap     = i_queue_data[0][104+MFLAG_SNAP];
  assign rec_note     = i_queue_data[0][104+MFLAG_NOTE];
  assign rec_reason   = i_queue_data[0][114:112];
  assign out_take     = o_rec_valid && i_rec_ready;
  assign out_close    = o_rec[0][104+MFLAG_CLOSE];
  assign out_index    = o_rec[0][INDEX_CHECK_W-1:0];
  assign out_members  = o_rec[1][0+:MEMBER_W];
  assign out_snaps    = o_rec[1][8+:MEMBER_W];
  assign out_notes    = o_rec[1][16+:MEMBER_W];
  assign token_ch     = i_token.ch[CH_CHECK_W-1:0];
  assign token_void   = !i_token.snap && i_token.reason == 3'd0;

  assign t_token      = i_token_valid && track_r && t_open_r && i_token.slot == t_slot_r;
  assign t_rec_member = rec_take && track_r && rec_index == t_index_r;
  assign t_closing    = i_close_push && track_r && t_open_r && i_close_slot == t_slot_r;
  assign out_member   = out_take && !out_close;
  assign w_out        = out_take && out_close && w_track_r && out_index == w_index_r;
  assign t_complete   = t_known_r && MEMBER_W'($countones(t_given_r)) == t_count_r;
  assign offered      = o_rec_valid && out_close;
  assign flowing      = !(o_rec_valid && !i_rec_ready) && !(i_ring_enable && i_ring_full);

  always_comb begin
    for (int s = 0; s < MEAS_OPEN; s++) begin
      given_now[s] = given_r[s];
      if (i_token_valid && i_token.slot == 1'(s)) begin
        given_now[s][token_ch] = 1'b1;
      end
    end
  end

  // Per-slot record of the tokens delivered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r    <= '0;
      count_r    <= '0;
      given_r    <= '0;
      pending_r  <= '0;
      sequence_r <= '0;
    end else begin
      for (int s = 0; s < MEAS_OPEN; s++) begin
        if (o_open_now && o_open_slot == 1'(s)) begin
          known_r[s] <= 1'b0;
          count_r[s] <= '0;
          given_r[s] <= '0;
        end else begin
          if (i_member_valid[s]) begin
            known_r[s] <= 1'b1;
            count_r[s] <= MEMBER_W'(i_member_count[s]);
          end
          given_r[s] <= given_now[s];
        end
      end
      pending_r <= pending_r + PENDING_W'(o_open_now) - PENDING_W'(i_close_push);
      if (o_open_now) begin
        sequence_r <= sequence_r + 1'b1;
      end
    end
  end

  // The tracked tic. The proof picks it freely through i_track, so it stands
  // for every measured tic, and simulation draws it at random.
`ifdef SYNTHESIS
  assign pick = i_track;
`else
  logic pick_r;

  always_ff @(posedge i_clk) pick_r <= 1'($urandom);
  assign pick = pick_r;

  logic unused_track;
  assign unused_track = i_track;
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r     <= 1'b0;
      t_open_r    <= 1'b0;
      t_slot_r    <= 1'b0;
      t_index_r   <= '0;
      t_older_r   <= 1'b0;
      t_ahead_r   <= '0;
      t_known_r   <= 1'b0;
      t_count_r   <= '0;
      t_given_r   <= '0;
      t_snaps_r   <= '0;
      t_notes_r   <= '0;
      t_dropped_r <= 1'b0;
    end else if (!track_r && o_open_now && pick) begin
      track_r     <= 1'b1;
      t_open_r    <= 1'b1;
      t_slot_r    <= o_open_slot;
      t_index_r   <= i_tic_index[INDEX_CHECK_W-1:0];
      t_older_r   <= o_open[!o_open_slot];
      t_ahead_r   <= pending_r - PENDING_W'(i_close_push);
      t_known_r   <= 1'b0;
      t_count_r   <= '0;
      t_given_r   <= '0;
      t_snaps_r   <= '0;
      t_notes_r   <= '0;
      t_dropped_r <= 1'b0;
    end else if (track_r) begin
      if (t_open_r && !o_open[t_slot_r]) begin
        t_open_r <= 1'b0;
      end
      if (!o_open[!t_slot_r]) begin
        t_older_r <= 1'b0;
      end
      if (i_close_push && !t_closing) begin
        t_ahead_r <= t_ahead_r - 1'b1;
      end
      if (t_open_r && i_member_valid[t_slot_r]) begin
        t_known_r <= 1'b1;
        t_count_r <= MEMBER_W'(i_member_count[t_slot_r]);
      end

      if (t_token) begin
        t_given_r[token_ch] <= 1'b1;
        if (o_rec_drop) begin
          t_dropped_r <= 1'b1;
        end
        if (i_token.snap) begin
          t_snaps_r <= t_snaps_r + 1'b1;
        end else if (!token_void) begin
          t_notes_r <= t_notes_r + 1'b1;
        end
      end

      if (t_closing) begin
        track_r <= 1'b0;
      end
    end
  end

  // Records and closing records not yet written, and the tracked tic's
  // closing record on its way to the writer. A tic that closes while the
  // one before is still followed is not followed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_r    <= '0;
      unwritten_r <= '0;
      w_track_r   <= 1'b0;
      w_index_r   <= '0;
      w_snaps_r   <= '0;
      w_notes_r   <= '0;
      w_records_r <= '0;
      w_closes_r  <= '0;
    end else begin
      queued_r    <= queued_r + QUEUE_COUNT_W'(rec_take) - QUEUE_COUNT_W'(out_member);
      unwritten_r <= unwritten_r + PENDING_W'(i_close_push) - PENDING_W'(out_take && out_close);
      if (!w_track_r && t_closing) begin
        w_track_r   <= 1'b1;
        w_index_r   <= t_index_r;
        w_snaps_r   <= t_snaps_r;
        w_notes_r   <= t_notes_r;
        w_records_r <= queued_r - QUEUE_COUNT_W'(out_member);
        w_closes_r  <= unwritten_r - PENDING_W'(out_take && out_close);
      end else if (w_track_r) begin
        if (out_member) begin
          w_records_r <= w_records_r - 1'b1;
        end
        if (out_take && out_close && !w_out) begin
          w_closes_r <= w_closes_r - 1'b1;
        end
        if (w_out) begin
          w_track_r <= 1'b0;
        end
      end
    end
  end

  // Closing delay of every measured tic. A slot is held from its tic's
  // opening until the writer takes its closing record, and closing records
  // leave in tic order, so the oldest held slot's is the one offered. A
  // slot's count starts once its tic has all its tokens and no older tic is
  // open, and runs until its closing record is offered to the writer. The
  // bound holds while the ring takes records without waiting, so the count
  // runs only after the queue was seen empty with every record taken since,
  // and starts again otherwise.
  always_comb begin
    for (int s = 0; s < MEAS_OPEN; s++) begin
      due[s] = held_r[s] && known_r[s] && MEMBER_W'($countones(given_r[s])) == count_r[s] &&
          (oldest_r == 1'(s) || !o_open[oldest_r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= '0;
      oldest_r  <= 1'b0;
      settled_r <= 1'b0;
      wait_r    <= '0;
    end else begin
      if (o_open_now) begin
        held_r[o_open_slot] <= 1'b1;
      end
      if (out_take && out_close) begin
        held_r[oldest_r] <= 1'b0;
        oldest_r         <= !oldest_r;
      end
      settled_r <= flowing && (settled_r || !o_rec_valid);
      for (int s = 0; s < MEAS_OPEN; s++) begin
        if (!due[s] || (offered && oldest_r == 1'(s)) || !flowing || !settled_r) begin
          wait_r[s] <= '0;
        end else if (wait_r[s] != WAIT_W'(CLOSE_BOUND)) begin
          wait_r[s] <= wait_r[s] + 1'b1;
        end
      end
    end
  end

  // Environment: channel control reports the possible members of each
  // measured tic once, and each of them delivers one token for it, before or
  // after the report, while the tic is open
  // verilog_format: off
  for (genvar s = 0; s < MEAS_OPEN; s++) begin : g_slot_rules
    am_members_once: assume property (@(posedge i_clk)
        !i_rst_n || !i_member_valid[s]
          || (o_open[s] && !known_r[s] && 32'(i_member_count[s]) <= NUM_CHANNELS
            && 32'(i_member_count[s]) >= $countones(given_now[s])))
      else $error("%m: members reported twice, for a tic not open or below its tokens");
    am_tokens_owed: assume property (@(posedge i_clk)
        !i_rst_n || !(i_token_valid && i_token.slot == 1'(s))
          || (o_open[s] && !given_r[s][token_ch]
            && (!known_r[s] || 32'($countones(given_now[s])) <= 32'(count_r[s]))))
      else $error("%m: token for a tic not open, twice for a channel or past the members");
  end
  am_token_channel: assume property (@(posedge i_clk)
      !i_rst_n || !i_token_valid || 32'(i_token.ch) < NUM_CHANNELS)
    else $error("%m: token of a channel past NUM_CHANNELS");
  if (INDEX_CHECK_W < SMP_IDX_W) begin : g_index_rule
    // The proof compares the low index bits only, so every measured tic
    // takes the next value of them
    am_index_sequence: assume property (@(posedge i_clk)
        !i_rst_n || !o_open_now || i_tic_index[INDEX_CHECK_W-1:0] == sequence_r);
  end else begin : g_index_rule
    am_index_fresh: assume property (@(posedge i_clk)
        !i_rst_n || !o_open_now || !track_r || i_tic_index != SMP_IDX_W'(t_index_r))
      else $error("%m: tic measured with the index of a tic still in flight");
  end
  // verilog_format: on

  // verilog_format: off
  a_void_silent: assert property (@(posedge i_clk)
      !i_rst_n || !(i_token_valid && token_void) || !o_rec_drop)
    else $error("%m: withdrawal counted as a dropped record");
  a_token_recorded: assert property (@(posedge i_clk)
      !i_rst_n || !(t_token && !token_void) || t_rec_member || o_rec_drop)
    else $error("%m: token of a member neither recorded nor counted as dropped");
  a_member_record: assert property (@(posedge i_clk)
      !i_rst_n || !t_rec_member
        || (t_token && !token_void && rec_ch == token_ch && rec_snap == i_token.snap
          && rec_note == !i_token.snap && rec_reason == (i_token.snap ? 3'd0 : i_token.reason)))
    else $error("%m: member record without its token or with other flags");
  a_close_complete: assert property (@(posedge i_clk)
      !i_rst_n || !t_closing || (t_complete && !t_token))
    else $error("%m: tic closed before every token arrived");
  a_close_order: assert property (@(posedge i_clk)
      !i_rst_n || !t_closing || t_ahead_r == '0)
    else $error("%m: tic closed ahead of an earlier tic");
  a_close_owed: assert property (@(posedge i_clk)
      !i_rst_n || !i_close_push || pending_r != '0)
    else $error("%m: close of no measured tic");
  a_close_counts: assert property (@(posedge i_clk)
      !i_rst_n || !w_out
        || (out_members == w_snaps_r + w_notes_r && out_snaps == w_snaps_r
          && out_notes == w_notes_r))
    else $error("%m: closing record counts differ from the tokens of its tic");
  a_close_after: assert property (@(posedge i_clk)
      !i_rst_n || !w_out || (w_records_r == '0 && w_closes_r == '0))
    else $error("%m: closing record written ahead of a record queued before it or of an earlier tic's");
  a_close_written: assert property (@(posedge i_clk)
      !i_rst_n || !(out_take && out_close) || unwritten_r != '0)
    else $error("%m: closing record written for no closed tic");
  a_close_prompt: assert property (@(posedge i_clk)
      !i_rst_n || !(track_r && t_open_r && o_open[t_slot_r] && t_complete && !t_older_r)
        || t_closing)
    else $error("%m: complete oldest tic not closed at once");

  a_close_in_time: assert property (@(posedge i_clk)
      !i_rst_n || (wait_r[0] < WAIT_W'(CLOSE_BOUND) && wait_r[1] < WAIT_W'(CLOSE_BOUND)))
    else $error("%m: closing record not offered within CLOSE_BOUND cycles of the tic's last token");

  c_close_full: cover property (@(posedge i_clk)
      i_rst_n && t_closing && 32'(t_snaps_r) + 32'(t_notes_r) == NUM_CHANNELS - 1
        && t_count_r == MEMBER_W'(NUM_CHANNELS));
  c_close_dropped: cover property (@(posedge i_clk)
      i_rst_n && t_closing && t_dropped_r);
  c_token_early: cover property (@(posedge i_clk)
      i_rst_n && t_token && !t_known_r && !i_member_valid[t_slot_r]);
  c_close_behind: cover property (@(posedge i_clk)
      i_rst_n && t_closing && t_count_r != '0 && pending_r > 1);
  c_close_waited: cover property (@(posedge i_clk)
      i_rst_n && offered && wait_r[oldest_r] != '0);
  c_close_beside_token: cover property (@(posedge i_clk)
      i_rst_n && t_closing && i_token_valid && !token_void);
  // verilog_format: on

endmodule
