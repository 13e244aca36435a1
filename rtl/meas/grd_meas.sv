// Measurement assembler: tic slots, member records and the closing record
//
// A tic that is measured takes one of two slots. Channel control reports the
// member count at the tic's membership point and then one token per member,
// which is formatted into a record and queued for the measurement ring. The
// oldest slot closes once all its members have delivered, and its closing
// record goes through the same queue, so it always follows its member records.
module grd_meas
  import grd_pkg::*;
#(
    parameter int QUEUE_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Time base and ring 1
    input logic                 i_tic,
    input logic [SMP_IDX_W-1:0] i_tic_index,
    input logic [         31:0] i_tic_count,
    input logic [SMP_IDX_W-1:0] i_time,
    input logic                 i_ring_enable,

    // Open slots, as channel control needs them for membership
    output logic [MEAS_OPEN-1:0]                o_open,
    output logic [MEAS_OPEN-1:0][SMP_IDX_W-1:0] o_open_index,

    // Membership and tokens from channel control
    input logic                    i_member_valid,
    input logic                    i_member_slot,
    input logic [MEAS_COUNT_W-1:0] i_member_count,
    input logic                    i_token_valid,
    input meas_token_t             i_token,

    // Records to the measurement ring's writer
    output logic                                  o_rec_valid,
    input  logic                                  i_rec_ready,
    output logic [MEAS_BEATS-1:0][AXI_DATA_W-1:0] o_rec,
    output logic                                  o_rec_drop
);

  localparam int REC_W = MEAS_BEATS * AXI_DATA_W;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Slots
  logic [MEAS_OPEN-1:0]                   open_r;
  logic [MEAS_OPEN-1:0][   SMP_IDX_W-1:0] index_r;
  logic [MEAS_OPEN-1:0][            31:0] count_r;
  logic [MEAS_OPEN-1:0]                   known_r;
  logic [MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] members_r;
  logic [MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] snaps_r;
  logic [MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] notes_r;
  logic                                   head_r;
  logic                                   tail_r;
  logic [MEAS_COUNT_W-1:0]                skipped_r;

  // Tic intake and closing
  logic                                   block_done;
  logic                                   measure;
  logic                                   skip;
  logic [MEAS_COUNT_W-1:0]                delivered;
  logic                                   close_due;
  logic                                   close_push;
  logic                                   token_push;

  // Record queue
  logic [MEAS_BEATS-1:0][AXI_DATA_W-1:0]  token_rec;
  logic [MEAS_BEATS-1:0][AXI_DATA_W-1:0]  close_rec;
  logic                                   queue_valid;
  logic                                   queue_ready;
  logic [      REC_W-1:0]                 queue_data;
  logic [      REC_W-1:0]                 queue_out;
  logic [QUEUE_COUNT_W-1:0]               queue_count;

  // A tic is measured only while its block is still ahead of every channel
  assign block_done = i_time[SMP_IDX_W-1:8] > i_tic_index[SMP_IDX_W-1:8];
  assign measure = i_tic && i_ring_enable && !block_done && !(&open_r);
  assign skip = i_tic && !measure;

  assign delivered = snaps_r[head_r] + notes_r[head_r];
  assign close_due = open_r[head_r] && known_r[head_r] && delivered == members_r[head_r];

  // Tokens go first, and the closing record waits for a free entry
  assign token_push = i_token_valid && queue_ready;
  assign close_push = close_due && queue_ready && !i_token_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r    <= '0;
      known_r   <= '0;
      head_r    <= 1'b0;
      tail_r    <= 1'b0;
      skipped_r <= '0;
    end else begin
      if (measure) begin
        open_r[tail_r]    <= 1'b1;
        known_r[tail_r]   <= 1'b0;
        snaps_r[tail_r]   <= '0;
        notes_r[tail_r]   <= '0;
        members_r[tail_r] <= '0;
        index_r[tail_r]   <= i_tic_index;
        count_r[tail_r]   <= i_tic_count;
        tail_r            <= !tail_r;
      end
      if (i_member_valid) begin
        known_r[i_member_slot]   <= 1'b1;
        members_r[i_member_slot] <= i_member_count;
      end
      if (i_token_valid) begin
        if (i_token.snap) begin
          snaps_r[i_token.slot] <= snaps_r[i_token.slot] + 1'b1;
        end else begin
          notes_r[i_token.slot] <= notes_r[i_token.slot] + 1'b1;
        end
      end
      if (close_push) begin
        open_r[head_r] <= 1'b0;
        head_r         <= !head_r;
      end
      if (close_push) begin
        skipped_r <= MEAS_COUNT_W'(skip);
      end else if (skip && skipped_r != '1) begin
        skipped_r <= skipped_r + 1'b1;
      end
    end
  end

  // Member record
  always_comb begin
    meas_token_t token;
    token = i_token;
    token_rec = '0;
    token_rec[0][63:0] = index_r[token.slot];
    token_rec[0][95:64] = count_r[token.slot];
    token_rec[0][102:96] = token.ch;
    token_rec[0][104+MFLAG_SNAP] = token.snap;
    token_rec[0][104+MFLAG_NOTE] = !token.snap;
    token_rec[0][114:112] = token.snap ? 3'd0 : token.reason;
    if (token.snap) begin
      token_rec[0][104+MFLAG_LOOP] = token.loop_valid;
      token_rec[0][104+MFLAG_AV]   = token.loop_valid && token.loop_word0[13];
      token_rec[0][104+MFLAG_CL]   = token.loop_valid && token.loop_word0[11];
      token_rec[0][104+MFLAG_PL]   = token.loop_valid && token.loop_word0[10];
      token_rec[0][117:116]        = token.cfg_ver;
      token_rec[0][119:118]        = token.track;
      token_rec[1][61:0]           = {token.code_chip, token.code_phase};
      token_rec[1][95:64]          = token.epoch;
      token_rec[1][109:96]         = token.ovl_idx;
      token_rec[1][127:112]        = token.sc_count;
      token_rec[2][47:0]           = token.carr_phase;
      token_rec[2][79:48]          = token.carr_cycles;
      token_rec[2][127:80]         = token.carr_rate;
      token_rec[3][47:0]           = token.sc_phase;
      if (token.loop_valid) begin
        token_rec[3][63:48]  = token.loop_word0;
        token_rec[3][127:64] = token.rho;
      end
    end
  end

  // Closing record
  always_comb begin
    close_rec = '0;
    close_rec[0][63:0] = index_r[head_r];
    close_rec[0][95:64] = count_r[head_r];
    close_rec[0][102:96] = MEAS_CLOSE_CH;
    close_rec[0][104+MFLAG_CLOSE] = 1'b1;
    close_rec[1][7:0] = members_r[head_r];
    close_rec[1][15:8] = snaps_r[head_r];
    close_rec[1][23:16] = notes_r[head_r];
    close_rec[1][31:24] = skipped_r;
  end

  // Record queue; a member record that finds it full is dropped and counted
  assign queue_valid = token_push || close_push;
  assign queue_data  = token_push ? REC_W'(token_rec) : REC_W'(close_rec);

  grd_fifo #(
      .WIDTH(REC_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_valid),
      .o_ready(queue_ready),
      .i_data (queue_data),
      .o_valid(o_rec_valid),
      .i_ready(i_rec_ready),
      .o_data (queue_out),
      .o_count(queue_count)
  );

  assign o_rec = queue_out;
  assign o_rec_drop = i_rst_n && i_token_valid && !queue_ready;
  assign o_open = open_r;
  assign o_open_index = index_r;

  // Only the block of the time base matters here
  logic unused_time;
  assign unused_time = ^i_time[7:0];

  // Assembler checks
  // verilog_format: off
  a_token_open: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token_valid |-> open_r[i_token.slot])
    else $error("%m: token for a tic that is not open");
  a_member_open: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_member_valid |-> open_r[i_member_slot] && !known_r[i_member_slot])
    else $error("%m: membership for a closed or known tic");
  a_token_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_token_valid && known_r[i_token.slot] |->
      snaps_r[i_token.slot] + notes_r[i_token.slot] < members_r[i_token.slot])
    else $error("%m: more tokens than members");
  a_queue_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH))
    else $error("%m: record queue count past its depth");
  a_rec_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(o_rec))
    else $error("%m: record withdrawn before the writer took it");
  // verilog_format: on

endmodule
