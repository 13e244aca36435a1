// Tic closing of grd_meas: every token counted once, and each measured tic
// closed once, after all its tokens and in tic order. Records are seen as they
// enter the record queue, whose order the grd_fifo proof covers.
module grd_meas_props
  import grd_pkg::*;
#(
    parameter  int NUM_CHANNELS  = SMALL_CHANNELS,
    parameter  int INDEX_CHECK_W = SMP_IDX_W,
    parameter  int CLOSE_BOUND   = 64,
    localparam int CH_CHECK_W    = NUM_CHANNELS > 1 ? $clog2(NUM_CHANNELS) : 1,
    localparam int MEMBER_W      = $clog2(NUM_CHANNELS + 1),
    localparam int PENDING_W     = 5,
    localparam int WAIT_W        = $clog2(CLOSE_BOUND + 1),
    localparam int IDLE_BOUND    = 3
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

  // Record fields
  logic                                       rec_take;
  logic                                       rec_close;
  logic [   CH_CHECK_W-1:0]                   rec_ch;
  logic [INDEX_CHECK_W-1:0]                   rec_index;
  logic                                       rec_snap;
  logic                                       rec_note;
  logic [              2:0]                   rec_reason;
  logic [     MEMBER_W-1:0]                   rec_members;
  logic [     MEMBER_W-1:0]                   rec_snaps;
  logic [     MEMBER_W-1:0]                   rec_notes;
  logic [   CH_CHECK_W-1:0]                   token_ch;
  logic                                       token_void;

  // Tokens of each open slot, as channel control delivers them
  logic [    MEAS_OPEN-1:0]                   known_r;
  logic [    MEAS_OPEN-1:0][    MEMBER_W-1:0] count_r;
  logic [    MEAS_OPEN-1:0][NUM_CHANNELS-1:0] given_r;
  logic [    MEAS_OPEN-1:0][NUM_CHANNELS-1:0] given_now;
  logic [    PENDING_W-1:0]                   pending_r;
  logic [INDEX_CHECK_W-1:0]                   sequence_r;

  // The tracked tic, from its opening to its closing record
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
  logic                                       t_rec_hit;
  logic                                       t_rec_member;
  logic                                       t_rec_closing;
  logic                                       t_complete;
  logic                                       pick;

  // Wait of the tracked tic's closing record once it is due
  logic                                       t_due;
  logic                                       t_due_r;
  logic                                       wait_r;
  logic [INDEX_CHECK_W-1:0]                   wait_index_r;
  logic [       WAIT_W-1:0]                   wait_count_r;
  logic [                1:0]                   wait_idle_r;
  logic                                       wait_offered;
  logic                                       flowing;
  logic                                       settled_r;

  assign rec_take      = i_queue_valid && i_queue_ready;
  assign rec_close     = i_queue_data[0][104+MFLAG_CLOSE];
  assign rec_ch        = i_queue_data[0][96+:CH_CHECK_W];
  assign rec_index     = i_queue_data[0][INDEX_CHECK_W-1:0];
  assign rec_snap      = i_queue_data[0][104+MFLAG_SNAP];
  assign rec_note      = i_queue_data[0][104+MFLAG_NOTE];
  assign rec_reason    = i_queue_data[0][114:112];
  assign rec_members   = i_queue_data[1][0+:MEMBER_W];
  assign rec_snaps     = i_queue_data[1][8+:MEMBER_W];
  assign rec_notes     = i_queue_data[1][16+:MEMBER_W];
  assign token_ch      = i_token.ch[CH_CHECK_W-1:0];
  assign token_void    = !i_token.snap && i_token.reason == 3'd0;

  assign t_token       = i_token_valid && track_r && t_open_r && i_token.slot == t_slot_r;
  assign t_rec_hit     = track_r && rec_index == t_index_r;
  assign t_rec_member  = rec_take && t_rec_hit && !rec_close;
  assign t_rec_closing = rec_take && t_rec_hit && rec_close;
  assign t_complete    = t_known_r && MEMBER_W'($countones(t_given_r)) == t_count_r;
  assign t_due         = track_r && t_complete && !t_older_r;
  assign wait_offered  = o_rec_valid && o_rec[0][104+MFLAG_CLOSE]
      && o_rec[0][INDEX_CHECK_W-1:0] == wait_index_r;
  assign flowing       = !(o_rec_valid && !i_rec_ready) && !(i_ring_enable && i_ring_full);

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
      pending_r <= pending_r + PENDING_W'(o_open_now) - PENDING_W'(rec_take && rec_close);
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
      t_ahead_r   <= pending_r - PENDING_W'(rec_take && rec_close);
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
      if (rec_take && rec_close && !t_rec_hit) begin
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

      if (t_rec_closing) begin
        track_r <= 1'b0;
      end
    end
  end

  // Closing delay. The count starts when the tracked tic has all its tokens
  // and no older tic is open, and runs until its closing record is offered to
  // the writer. The bound holds while the ring takes records without waiting,
  // so the count runs only after the queue was seen empty with every record
  // taken since, and starts again otherwise. A tic that falls due while an
  // earlier one is still counted is not timed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_due_r      <= 1'b0;
      settled_r    <= 1'b0;
      wait_r       <= 1'b0;
      wait_index_r <= '0;
      wait_count_r <= '0;
      wait_idle_r  <= '0;
    end else begin
      t_due_r   <= t_due;
      settled_r <= flowing && (settled_r || !o_rec_valid);
      if (wait_r) begin
        if (wait_offered) begin
          wait_r <= 1'b0;
        end else if (!flowing || !settled_r) begin
          wait_count_r <= '0;
          wait_idle_r  <= '0;
        end else begin
          if (wait_count_r != WAIT_W'(CLOSE_BOUND)) begin
            wait_count_r <= wait_count_r + 1'b1;
          end
          if (!i_token_valid && wait_idle_r != 2'(IDLE_BOUND)) begin
            wait_idle_r <= wait_idle_r + 1'b1;
          end
        end
      end else if (t_due && !t_due_r) begin
        wait_r       <= 1'b1;
        wait_index_r <= t_index_r;
        wait_count_r <= '0;
        wait_idle_r  <= '0;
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
      !i_rst_n || !t_rec_closing || (t_complete && !i_token_valid))
    else $error("%m: tic closed before every token arrived");
  a_close_counts: assert property (@(posedge i_clk)
      !i_rst_n || !t_rec_closing
        || (rec_members == t_snaps_r + t_notes_r && rec_snaps == t_snaps_r
          && rec_notes == t_notes_r))
    else $error("%m: closing record counts differ from the tokens of its tic");
  a_close_order: assert property (@(posedge i_clk)
      !i_rst_n || !t_rec_closing || t_ahead_r == '0)
    else $error("%m: tic closed ahead of an earlier tic");
  a_close_owed: assert property (@(posedge i_clk)
      !i_rst_n || !(rec_take && rec_close) || pending_r != '0)
    else $error("%m: closing record of no measured tic");
  a_close_prompt: assert property (@(posedge i_clk)
      !i_rst_n || !(track_r && t_open_r && o_open[t_slot_r] && t_complete && !t_older_r
        && i_queue_ready && !i_token_valid) || t_rec_closing)
    else $error("%m: complete oldest tic not closed although the queue had room");

  a_close_idle: assert property (@(posedge i_clk)
      !i_rst_n || !wait_r || wait_idle_r < 2'(IDLE_BOUND))
    else $error("%m: closing record waited IDLE_BOUND cycles without a token ahead of it");
  a_close_in_time: assert property (@(posedge i_clk)
      !i_rst_n || !wait_r || wait_count_r < WAIT_W'(CLOSE_BOUND))
    else $error("%m: closing record not offered within CLOSE_BOUND cycles of the tic's last token");

  c_close_full: cover property (@(posedge i_clk)
      i_rst_n && t_rec_closing && 32'(t_snaps_r) + 32'(t_notes_r) == NUM_CHANNELS - 1
        && t_count_r == MEMBER_W'(NUM_CHANNELS));
  c_close_dropped: cover property (@(posedge i_clk)
      i_rst_n && t_rec_closing && t_dropped_r);
  c_token_early: cover property (@(posedge i_clk)
      i_rst_n && t_token && !t_known_r && !i_member_valid[t_slot_r]);
  c_close_behind: cover property (@(posedge i_clk)
      i_rst_n && t_rec_closing && t_count_r != '0 && pending_r > 1);
  c_close_waited: cover property (@(posedge i_clk)
      i_rst_n && wait_r && wait_offered && wait_count_r != '0);
  // verilog_format: on

endmodule
