// Tic tokens of one engine's channels
//
// For each open tic we keep one bit per channel for the token it still owes.
// The bits are set at the tic's membership point for every possible member,
// and a channel's pass over the tic's block turns its bit into a snapshot or
// note. A stop or a lost START before that pass turns it into a note or a
// withdrawal, which leaves one at a time behind the pass tokens.
module grd_sched_tokens
  import grd_pkg::*;
  import grd_chan_pkg::*;
#(
    parameter int NUM_PORTS = SMALL_PORTS,
    parameter int NUM_ENGINES = SMALL_ENGINES,
    parameter int ENGINE = 0,
    parameter int CPE = SMALL_CHANNELS / SMALL_ENGINES,
    localparam int LOCAL_W = $clog2(CPE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ports and queue heads
    input logic [NUM_PORTS-1:0]                i_port_up,
    input logic [      CPE-1:0][   PORT_W-1:0] i_shadow_port,
    input logic [      CPE-1:0][          1:0] i_queue_count,
    input logic [      CPE-1:0]                i_queue_head_start,
    input logic [      CPE-1:0][BLK_IDX_W-1:0] i_queue_head_blk,

    // Channel state
    input logic         [CPE-1:0]                i_run,
    input logic         [CPE-1:0]                i_start_pass,
    input logic         [CPE-1:0]                i_inflight,
    input logic         [CPE-1:0]                i_stopped,
    input logic         [CPE-1:0][MEAS_OPEN-1:0] i_stopped_after,
    input stop_reason_e [CPE-1:0]                i_reason,
    input logic         [CPE-1:0]                i_restart,

    // Pass end, registered
    input logic                       i_done_valid,
    input logic         [LOCAL_W-1:0] i_done_local,
    input stop_reason_e               i_done_stop,
    input logic                       i_snap_valid,
    input logic                       i_snap_slot,
    input logic                       i_snap_taken,
    input logic                       i_snap_late,
    input logic                       i_snap_overrun,
    input meas_snap_t                 i_snap,

    // Open tics
    input  logic        [MEAS_OPEN-1:0]                   i_member_pending,
    input  logic        [MEAS_OPEN-1:0]                   i_member_point,
    input  logic        [MEAS_OPEN-1:0][   BLK_IDX_W-1:0] i_snap_blk,
    output logic        [MEAS_OPEN-1:0][         CPE-1:0] o_owed,
    output logic        [MEAS_OPEN-1:0]                   o_member_valid,
    output logic        [MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] o_member_count,
    output logic                                          o_token_valid,
    output meas_token_t                                   o_token,
    input  logic                                          i_token_room
);

  localparam int ENG_SHIFT = $clog2(NUM_ENGINES);

  // Tokens owed per open tic, and notes waiting to leave
  logic         [MEAS_OPEN-1:0][         CPE-1:0] owed_r;
  logic         [MEAS_OPEN-1:0][         CPE-1:0] head_le_r;
  logic         [MEAS_OPEN-1:0][         CPE-1:0] member;
  logic         [MEAS_OPEN-1:0][         CPE-1:0] lost;
  logic         [MEAS_OPEN-1:0][         CPE-1:0] note_pend_r;
  logic         [MEAS_OPEN-1:0][         CPE-1:0] noted_r;
  logic         [MEAS_OPEN-1:0][         CPE-1:0] stop_note;
  stop_reason_e [MEAS_OPEN-1:0][         CPE-1:0] note_reason_r;
  logic                                           note_slot;
  logic         [      CPE-1:0]                   note_pick;
  logic         [  LOCAL_W-1:0]                   note_local;
  stop_reason_e                                   note_reason;
  logic                                           note_take;
  logic                                           pass_token;
  logic         [      CPE-1:0]                   start_up;
  logic         [MEAS_OPEN-1:0]                   member_valid_r;
  logic         [MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] member_count_r;
  logic                                           token_valid_r;
  meas_token_t                                    token_r;

  // At the membership point a channel may be a member when it runs, its
  // START is in flight, a queued START on a port that is up targets the tic's
  // block or an earlier one, or it has already stopped with a note. The queue
  // compare is registered, which is safe because the membership point comes a
  // few cycles after the last START that can pass the late check. A START
  // queued on a down port is left out here rather than withdrawn a cycle
  // later, so a port that comes back in that cycle cannot make it a member.
  always_comb begin
    for (int l = 0; l < CPE; l++) begin
      start_up[l] = port_bit(MAX_PORTS'(i_port_up), i_shadow_port[l], NUM_PORTS);
    end
    for (int s = 0; s < MEAS_OPEN; s++) begin
      for (int l = 0; l < CPE; l++) begin
        logic queued;
        queued = i_queue_count[l] != 2'd0 && i_queue_head_start[l] && head_le_r[s][l];

        // A stop taken after the time base passed the tic gives a note
        stop_note[s][l] = i_stopped[l] && i_stopped_after[l][s];
        member[s][l] = i_run[l] || i_start_pass[l] || (queued && start_up[l]) || noted_r[s][l] ||
            stop_note[s][l];

        // A possible member that neither runs nor has its START queued or in
        // flight has lost its START (flushed, or its port went down)
        lost[s][l] = owed_r[s][l] && !i_run[l] && !i_inflight[l] && !i_stopped[l] &&
            !(queued && start_up[l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < MEAS_OPEN; s++) begin
      for (int l = 0; l < CPE; l++) begin
        head_le_r[s][l] <= i_queue_head_blk[l] <= i_snap_blk[s];
      end
    end
  end

  // The pass over the tic's block hands in its snapshot or note
  assign pass_token = i_done_valid && i_snap_valid &&
      ((owed_r[i_snap_slot] >> i_done_local) & CPE'(1)) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r         <= '0;
      noted_r        <= '0;
      note_pend_r    <= '0;
      note_reason_r  <= {(MEAS_OPEN * CPE) {STOP_NONE}};
      member_valid_r <= '0;
      member_count_r <= '0;
    end else begin
      member_valid_r <= i_member_point;
      for (int s = 0; s < MEAS_OPEN; s++) begin
        if (i_member_point[s]) begin
          // Gather the possible members; those stopped with a note owe nothing
          owed_r[s]         <= member[s] & ~noted_r[s] & ~stop_note[s];
          noted_r[s]        <= '0;
          member_count_r[s] <= MEAS_COUNT_W'($countones(member[s]));
          for (int l = 0; l < CPE; l++) begin
            if (stop_note[s][l] && !noted_r[s][l]) begin
              note_pend_r[s][l]   <= 1'b1;
              note_reason_r[s][l] <= i_reason[l];
            end
          end
        end else if (i_member_pending[s]) begin
          // Notes before the membership point, for the first stop only
          for (int l = 0; l < CPE; l++) begin
            if (stop_note[s][l] && !noted_r[s][l]) begin
              noted_r[s][l]       <= 1'b1;
              note_pend_r[s][l]   <= 1'b1;
              note_reason_r[s][l] <= i_reason[l];
            end
          end
        end else begin
          for (int l = 0; l < CPE; l++) begin
            // A stop before the pass gives a note when it came after the tic,
            // and a withdrawal otherwise
            if (owed_r[s][l] && i_stopped[l]) begin
              owed_r[s][l]        <= 1'b0;
              note_pend_r[s][l]   <= 1'b1;
              note_reason_r[s][l] <= i_stopped_after[l][s] ? i_reason[l] : STOP_NONE;
            end
            if (lost[s][l]) begin
              owed_r[s][l]        <= 1'b0;
              note_pend_r[s][l]   <= 1'b1;
              note_reason_r[s][l] <= STOP_NONE;
            end
          end
        end
      end
      if (pass_token) begin
        owed_r[i_snap_slot][i_done_local] <= 1'b0;
      end
      if (note_take) begin
        note_pend_r[note_slot][note_local] <= 1'b0;
      end
    end
  end

  // Notes and withdrawals leave one at a time, the first tic's first, behind
  // pass tokens and while the merge has room for them
  assign note_slot = !(|note_pend_r[0]);
  assign note_pick = note_pend_r[note_slot] & (~note_pend_r[note_slot] + 1'b1);
  assign note_take = |note_pend_r && !pass_token && i_token_room;

  always_comb begin
    note_local  = '0;
    note_reason = STOP_NONE;
    for (int l = 0; l < CPE; l++) begin
      if (note_pick[l]) begin
        note_local  = note_local | LOCAL_W'(l);
        note_reason = note_reason_r[note_slot][l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_valid_r <= 1'b0;
    end else begin
      token_valid_r <= pass_token || note_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_token) begin
      token_r       <= '0;
      token_r.slot  <= i_snap_slot;
      token_r.ch    <= CH_W'((32'(i_done_local) << ENG_SHIFT) | ENGINE);
      token_r.pass  <= 1'b1;
      token_r.state <= i_snap;
      if (i_snap_late && ((i_restart >> i_done_local) & CPE'(1)) == '0) begin
        // A START after the tic for a channel that was stopped: a withdrawal
        token_r.reason <= 3'(STOP_NONE);
      end else if (i_snap_overrun) begin
        token_r.reason <= 3'(STOP_OVERRUN);
      end else if (i_snap_taken) begin
        token_r.snap <= 1'b1;
      end else if (i_snap_late) begin
        token_r.reason <= MEAS_NOTE_START;
      end else begin
        token_r.reason <= 3'(STOP_CONFIG);
      end
    end else if (note_take) begin
      token_r        <= '0;
      token_r.slot   <= note_slot;
      token_r.ch     <= CH_W'((32'(note_local) << ENG_SHIFT) | ENGINE);
      token_r.reason <= 3'(note_reason);
    end
  end

  assign o_owed         = owed_r;
  assign o_token_valid  = token_valid_r;
  assign o_token        = token_r;
  assign o_member_valid = member_valid_r;
  assign o_member_count = member_count_r;

  // One token per member and tic
  // verilog_format: off
  a_pass_token_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid && i_snap_valid |-> pass_token)
    else $error("%m: snapshot pass of a channel that owes no token");
  a_pass_token_reason: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_token && !i_snap_overrun && !i_snap_taken && !i_snap_late |-> i_done_stop == STOP_CONFIG)
    else $error("%m: snapshot missing from a pass that ran at the tic");
  a_one_token: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(|(owed_r & note_pend_r)) && !(|(owed_r & noted_r)))
    else $error("%m: channel owes a token and has a note for the same tic");
  for (genvar s = 0; s < MEAS_OPEN; s++) begin : g_slot_check
    a_owed_after_gather: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_member_pending[s] |-> owed_r[s] == '0)
      else $error("%m: token owed before the membership point");
  end
  a_token_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_token |-> !note_take)
    else $error("%m: note and pass token in one cycle");
  a_one_tic_per_block: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |(owed_r[0] & owed_r[1]) |-> i_snap_blk[0] != i_snap_blk[1])
    else $error("%m: channel owes tokens to two tics of one block");
  // verilog_format: on

endmodule
