// Eligibility and round-robin pick of one engine's channels
//
// A channel is eligible when it is running (or stopped with a START at the
// head of its queue), its next block is complete on its port and passed by the
// time base, and the scheduler does not hold it back. The block compare is
// split over two registered stages, so eligibility lags the channel state by
// two cycles. The scheduler holds a channel for that long after each pass end,
// and the pass build repeats the compare on live state anyway.
module grd_sched_pick
  import grd_pkg::*;
  import grd_chan_pkg::*;
#(
    parameter int NUM_PORTS = SMALL_PORTS,
    parameter int CPE = SMALL_CHANNELS / SMALL_ENGINES,
    localparam int LOCAL_W = $clog2(CPE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Front end
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input logic [SMP_IDX_W-1:0]                i_time,

    // Block held back until a tic's membership point
    input logic                 i_gate_valid,
    input logic [BLK_IDX_W-1:0] i_gate_blk,

    // Channel state and queue heads
    input logic [CPE-1:0]                i_run,
    input logic [CPE-1:0][BLK_IDX_W-1:0] i_next_blk,
    input logic [CPE-1:0][   PORT_W-1:0] i_run_port,
    input logic [CPE-1:0]                i_hold,
    input logic [CPE-1:0][          1:0] i_queue_count,
    input logic [CPE-1:0]                i_queue_head_start,
    input logic [CPE-1:0][BLK_IDX_W-1:0] i_queue_head_blk,
    input logic [CPE-1:0][   PORT_W-1:0] i_shadow_port,

    // Pick, taken while the pass build is idle
    input  logic                                i_idle,
    output logic                                o_pick_valid,
    output logic [      CPE-1:0]                o_pick,
    output logic [  LOCAL_W-1:0]                o_pick_local,
    output logic [NUM_PORTS-1:0][BLK_IDX_W-1:0] o_lim_blk
);

  localparam int BLK_HALF = BLK_IDX_W / 2;

  logic [NUM_PORTS-1:0][BLK_IDX_W-1:0] wr_blk_r;
  logic [BLK_IDX_W-1:0]                time_blk_r;
  logic [BLK_IDX_W-1:0]                time_gate_r;
  logic [NUM_PORTS-1:0][BLK_IDX_W-1:0] lim_blk_r;
  logic [MAX_PORTS-1:0][BLK_IDX_W-1:0] lim_all;

  // Eligibility
  logic [      CPE-1:0]                above_hi_r;
  logic [      CPE-1:0]                equal_hi_r;
  logic [      CPE-1:0]                above_lo_r;
  logic [      CPE-1:0]                complete_r;
  logic [      CPE-1:0]                elig_r;
  logic [      CPE-1:0]                above_hi_nxt;
  logic [      CPE-1:0]                equal_hi_nxt;
  logic [      CPE-1:0]                above_lo_nxt;
  logic [      CPE-1:0]                complete_nxt;
  logic [      CPE-1:0]                elig_nxt;

  // Round robin
  logic [      CPE-1:0]                rr_mask_r;
  logic [      CPE-1:0]                masked;
  logic [      CPE-1:0]                candidates;
  logic [      CPE-1:0]                pick_onehot;
  logic [      CPE-1:0]                pick_hit;

  // Only the block of the time base is compared
  logic                                unused_time;
  assign unused_time = ^i_time[7:0];

  // Blocks a pass may take: complete on the port, passed by the time base and
  // below the block of a tic whose membership is still open. A block is never
  // started before the time base has passed it, so a tic inside it has fired
  // and frozen its commits before the pass is decided, even when the
  // channel's port runs ahead of the reference port. The tic gate arrives a
  // cycle after the tic and meets the time base a stage later, so it is in
  // force before the time base can have passed the tic's block.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_blk_r    <= '0;
      time_blk_r  <= '0;
      time_gate_r <= '0;
      lim_blk_r   <= '0;
    end else begin
      time_blk_r  <= i_time[SMP_IDX_W-1:8];
      time_gate_r <= i_gate_valid && i_gate_blk < time_blk_r ? i_gate_blk : time_blk_r;
      for (int p = 0; p < NUM_PORTS; p++) begin
        wr_blk_r[p]  <= i_wr_index[p][SMP_IDX_W-1:8];
        lim_blk_r[p] <= wr_blk_r[p] < time_gate_r ? wr_blk_r[p] : time_gate_r;
      end
    end
  end

  assign lim_all = (MAX_PORTS * BLK_IDX_W)'(lim_blk_r);

  // Block compare in two stages, then eligibility
  always_comb begin
    for (int l = 0; l < CPE; l++) begin
      logic [BLK_IDX_W-1:0] blk;
      logic [BLK_IDX_W-1:0] wr_blk;
      logic [   PORT_W-1:0] port;
      logic                 port_ok;
      logic                 waiting;
      blk = i_run[l] ? i_next_blk[l] : i_queue_head_blk[l];
      port = i_run[l] ? i_run_port[l] : i_shadow_port[l];
      port_ok = 32'(port) < NUM_PORTS;
      wr_blk = port_block(lim_all, port, NUM_PORTS);
      waiting = !i_run[l] && i_queue_count[l] != 2'd0 && i_queue_head_start[l];
      above_hi_nxt[l] = port_ok && blk[BLK_IDX_W-1:BLK_HALF] < wr_blk[BLK_IDX_W-1:BLK_HALF];
      equal_hi_nxt[l] = port_ok && blk[BLK_IDX_W-1:BLK_HALF] == wr_blk[BLK_IDX_W-1:BLK_HALF];
      above_lo_nxt[l] = blk[BLK_HALF-1:0] < wr_blk[BLK_HALF-1:0];
      complete_nxt[l] = above_hi_r[l] || (equal_hi_r[l] && above_lo_r[l]);
      elig_nxt[l] = (i_run[l] || waiting) && complete_r[l] && !i_hold[l] && !pick_hit[l];
    end
  end

  // Round robin from the channel after the last pick
  assign masked = elig_r & rr_mask_r;
  assign candidates = |masked ? masked : elig_r;
  assign pick_onehot = candidates & (~candidates + 1'b1);
  assign pick_hit = i_idle ? pick_onehot : '0;

  always_comb begin
    o_pick_local = '0;
    for (int l = 0; l < CPE; l++) begin
      if (pick_onehot[l]) begin
        o_pick_local = o_pick_local | LOCAL_W'(l);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_hi_r <= '0;
      equal_hi_r <= '0;
      above_lo_r <= '0;
      complete_r <= '0;
      elig_r     <= '0;
      rr_mask_r  <= '0;
    end else begin
      above_hi_r <= above_hi_nxt;
      equal_hi_r <= equal_hi_nxt;
      above_lo_r <= above_lo_nxt;
      complete_r <= complete_nxt;
      elig_r     <= elig_nxt;
      if (i_idle && |elig_r) begin
        rr_mask_r <= ~(pick_onehot | (pick_onehot - 1'b1));
      end
    end
  end

  assign o_pick_valid = |elig_r;
  assign o_pick       = pick_hit;
  assign o_lim_blk    = lim_blk_r;

  // Pick checks
  // verilog_format: off
  a_pick_onehot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(pick_onehot) && (|elig_r == |pick_onehot))
    else $error("%m: round robin picked other than one eligible channel");
  // verilog_format: on

endmodule
