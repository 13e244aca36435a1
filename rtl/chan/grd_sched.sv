// Pass scheduler of one engine, and the state of its channels
//
// The engine's channels take turns in round robin (grd_sched_pick), and each
// picked pass is checked, fetched and handed to the engine (grd_sched_build).
// A channel is held back while it is in flight from its pick until its
// write-back, for a few cycles after that, while its loop update is
// outstanding, a configuration copy is pending or a stop waits for its pass.
// Here we keep each channel's run state, its next block and its stop reason.
// The tokens that the channels owe to the open tics are kept in
// grd_sched_tokens.
module grd_sched
  import grd_pkg::*;
  import grd_chan_pkg::*;
#(
    parameter int NUM_PORTS = SMALL_PORTS,
    parameter int NUM_CHANNELS = SMALL_CHANNELS,
    parameter int NUM_ENGINES = SMALL_ENGINES,
    parameter int ENGINE = 0,
    localparam int CPE = NUM_CHANNELS / NUM_ENGINES,
    localparam int LOCAL_W = $clog2(CPE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Front end
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input logic [NUM_PORTS-1:0]                i_port_up,
    input logic [NUM_PORTS-1:0]                i_port_down,
    input logic [NUM_PORTS-1:0]                i_port_settled,
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_up_index,
    input logic [SMP_IDX_W-1:0]                i_time,

    // Engine
    output logic      o_pass_valid,
    input  logic      i_pass_ready,
    output pass_in_t  o_pass,
    input  logic      i_done_valid,
    input  pass_out_t i_done,

    // Loop updates returned for this engine's channels
    input logic               i_upd_valid,
    input logic [LOCAL_W-1:0] i_upd_ch,
    input logic               i_upd_stop,

    // Context store
    output logic                    o_ctx_rd_req,
    output logic      [LOCAL_W-1:0] o_ctx_rd_ch,
    input  logic                    i_ctx_rd_gnt,
    input  chan_ctx_t               i_ctx_rdata,
    output logic                    o_ctx_wr,
    output logic      [LOCAL_W-1:0] o_ctx_wr_ch,
    output chan_ctx_t               o_ctx_wdata,
    output logic                    o_upd_rd_req,
    output logic      [LOCAL_W-1:0] o_upd_rd_ch,
    input  logic                    i_upd_rd_gnt,
    input  loop_upd_t               i_upd_rdata,

    // Configuration store
    output logic                                   o_active_rd_req,
    output logic      [LOCAL_W-1:0]                o_active_rd_ch,
    input  logic                                   i_active_rd_gnt,
    input  chan_cfg_t                              i_active_rdata,
    output logic                                   o_active_wr_req,
    output logic      [LOCAL_W-1:0]                o_active_wr_ch,
    output chan_cfg_t                              o_active_wdata,
    input  logic                                   i_active_wr_gnt,
    output logic                                   o_shadow_rd_req,
    output logic      [LOCAL_W-1:0]                o_shadow_rd_ch,
    input  logic                                   i_shadow_rd_gnt,
    input  chan_cfg_t                              i_shadow_rdata,
    output logic                                   o_copy_req,
    output logic      [LOCAL_W-1:0]                o_copy_ch,
    input  logic      [    CPE-1:0]                i_frozen,
    input  logic      [    CPE-1:0]                i_copy_pend,
    input  logic      [    CPE-1:0][SMP_IDX_W-1:0] i_commit_tic,
    input  logic      [    CPE-1:0][   PORT_W-1:0] i_shadow_port,
    input  logic      [    CPE-1:0]                i_stop_cfg,

    // Command queues
    input  logic [    CPE-1:0][          1:0] i_queue_count,
    input  logic [    CPE-1:0]                i_queue_head_start,
    input  logic [    CPE-1:0][BLK_IDX_W-1:0] i_queue_head_blk,
    output logic                              o_queue_rd,
    output logic [LOCAL_W-1:0]                o_queue_rd_ch,
    input  cmd_t                              i_queue_rdata,
    input  logic [    CPE-1:0]                i_stop_host,
    output logic [    CPE-1:0]                o_flush,

    // Channel state
    output logic [CPE-1:0]              o_run,
    output logic [CPE-1:0]              o_run_view,
    output logic [CPE-1:0]              o_stopped,
    output logic [CPE-1:0][ PORT_W-1:0] o_run_port,
    output logic [CPE-1:0][        2:0] o_stop_reason,
    output logic [CPE-1:0]              o_overrun,
    input  logic [CPE-1:0]              i_overrun_clr,
    output logic [CPE-1:0][        1:0] o_cfg_ver,
    output logic [CPE-1:0][EPOCH_W-1:0] o_epoch,
    output logic [CPE-1:0][       31:0] o_dumps,
    output logic [CPE-1:0][       31:0] o_block_lo,

    // Tic membership and tokens
    input  logic                                          i_gate_valid,
    input  logic        [BLK_IDX_W-1:0]                   i_gate_blk,
    input  logic        [MEAS_OPEN-1:0]                   i_member_open,
    input  logic        [MEAS_OPEN-1:0]                   i_member_pending,
    input  logic        [MEAS_OPEN-1:0]                   i_member_point,
    input  logic        [MEAS_OPEN-1:0]                   i_tic_passed,
    input  logic        [MEAS_OPEN-1:0][   BLK_IDX_W-1:0] i_snap_blk,
    input  logic        [MEAS_OPEN-1:0][  MEAS_VEC_W-1:0] i_snap_vec,
    output logic        [MEAS_OPEN-1:0]                   o_member_valid,
    output logic        [MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] o_member_count,
    output logic                                          o_token_valid,
    output meas_token_t                                   o_token,
    input  logic                                          i_token_room,
    output logic        [      CPE-1:0]                   o_start,

    // Events
    output logic o_evt_overrun,
    output logic o_evt_cfg_error
);

  localparam int ENG_SHIFT = $clog2(NUM_ENGINES);

  // Pass-end fields the channel state needs, registered off the engine
  typedef struct packed {
    logic               dumped;
    logic               commit_applied;
    stop_reason_e       stop;
    logic [1:0]         cfg_ver;
    logic [EPOCH_W-1:0] epoch;
    logic               snap_valid;
    logic               snap_slot;
    logic               snap_taken;
    logic               snap_late;
    logic               snap_overrun;
    meas_snap_t         snap;
  } done_info_t;

  // Per-channel state
  logic         [      CPE-1:0]                run_r;
  stop_reason_e [      CPE-1:0]                reason_r;
  logic         [      CPE-1:0]                overrun_r;
  logic         [      CPE-1:0][BLK_IDX_W-1:0] next_blk_r;
  logic         [      CPE-1:0][   PORT_W-1:0] run_port_r;
  logic         [      CPE-1:0][          1:0] cfg_ver_r;
  logic         [      CPE-1:0][  EPOCH_W-1:0] epoch_r;
  logic         [      CPE-1:0][         31:0] dumps_r;
  logic         [      CPE-1:0]                inflight_r;
  logic         [      CPE-1:0]                upd_out_r;
  logic         [      CPE-1:0]                upd_pend_r;
  logic         [      CPE-1:0]                stop_pend_r;
  stop_reason_e [      CPE-1:0]                stop_pend_reason_r;
  logic         [      CPE-1:0][MEAS_OPEN-1:0] stop_pend_after_r;
  logic         [      CPE-1:0][MEAS_OPEN-1:0] stopped_after_r;
  logic         [      CPE-1:0]                restart_r;
  logic         [      CPE-1:0]                start_pass_r;
  logic         [      CPE-1:0][   PORT_W-1:0] pass_port_r;
  logic         [      CPE-1:0][          1:0] settle_r;
  logic         [      CPE-1:0]                stopped_r;
  logic                                        evt_overrun_r;
  logic                                        evt_cfg_error_r;

  // Per-channel events of this cycle
  logic         [      CPE-1:0]                hold;
  logic         [      CPE-1:0]                done_hit;
  logic         [      CPE-1:0]                abort_hit;
  logic         [      CPE-1:0]                pick_hit;
  logic         [      CPE-1:0]                decide_hit;
  logic         [      CPE-1:0]                upd_hit;
  logic         [      CPE-1:0]                stop_req;
  stop_reason_e [      CPE-1:0]                stop_req_reason;
  logic         [      CPE-1:0][MEAS_OPEN-1:0] stop_req_after;
  logic         [      CPE-1:0]                stop_req_flush;

  // Pick and pass build
  logic                                        build_idle;
  logic                                        pick_valid;
  logic         [  LOCAL_W-1:0]                pick_local;
  logic         [NUM_PORTS-1:0][BLK_IDX_W-1:0] lim_blk;
  logic         [  LOCAL_W-1:0]                cur;
  logic                                        decided;
  logic                                        aborted;
  logic                                        hdr_start;
  logic         [   PORT_W-1:0]                hdr_port;
  logic         [BLK_IDX_W-1:0]                next_blk_after;

  // Tokens owed to the open tics
  logic         [MEAS_OPEN-1:0][      CPE-1:0] owed;

  // Write-back
  logic         [  LOCAL_W-1:0]                done_local;
  logic         [  LOCAL_W-1:0]                done_local_r;
  logic                                        done_valid_r;
  done_info_t                                  done_info_r;

  // A channel waits while it is in flight, after its pass end until its
  // eligibility has caught up, and for its update, copy or stop
  always_comb begin
    for (int l = 0; l < CPE; l++) begin
      hold[l] = settle_r[l] != 2'd0 || inflight_r[l] || upd_out_r[l] || i_copy_pend[l] ||
          stop_pend_r[l];
    end
  end

  grd_sched_pick #(
      .NUM_PORTS(NUM_PORTS),
      .CPE      (CPE)
  ) u_pick (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_index        (i_wr_index),
      .i_time            (i_time),
      .i_gate_valid      (i_gate_valid),
      .i_gate_blk        (i_gate_blk),
      .i_run             (run_r),
      .i_next_blk        (next_blk_r),
      .i_run_port        (run_port_r),
      .i_hold            (hold),
      .i_queue_count     (i_queue_count),
      .i_queue_head_start(i_queue_head_start),
      .i_queue_head_blk  (i_queue_head_blk),
      .i_shadow_port     (i_shadow_port),
      .i_idle            (build_idle),
      .o_pick_valid      (pick_valid),
      .o_pick            (pick_hit),
      .o_pick_local      (pick_local),
      .o_lim_blk         (lim_blk)
  );

  grd_sched_build #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_ENGINES(NUM_ENGINES),
      .ENGINE     (ENGINE),
      .CPE        (CPE)
  ) u_build (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_idle            (build_idle),
      .i_pick_valid      (pick_valid),
      .i_pick_local      (pick_local),
      .i_lim_blk         (lim_blk),
      .i_port_settled    (i_port_settled),
      .i_up_index        (i_up_index),
      .i_run             (run_r),
      .i_next_blk        (next_blk_r),
      .i_run_port        (run_port_r),
      .i_upd_pend        (upd_pend_r),
      .i_cfg_ver         (cfg_ver_r),
      .i_queue_count     (i_queue_count),
      .i_queue_head_start(i_queue_head_start),
      .i_queue_head_blk  (i_queue_head_blk),
      .i_shadow_port     (i_shadow_port),
      .i_frozen          (i_frozen),
      .i_commit_tic      (i_commit_tic),
      .i_owed            (owed),
      .i_snap_blk        (i_snap_blk),
      .i_snap_vec        (i_snap_vec),
      .o_cur             (cur),
      .o_decided         (decided),
      .o_aborted         (aborted),
      .o_start           (hdr_start),
      .o_port            (hdr_port),
      .o_next_blk        (next_blk_after),
      .o_ctx_rd_req      (o_ctx_rd_req),
      .o_ctx_rd_ch       (o_ctx_rd_ch),
      .i_ctx_rd_gnt      (i_ctx_rd_gnt),
      .i_ctx_rdata       (i_ctx_rdata),
      .o_upd_rd_req      (o_upd_rd_req),
      .o_upd_rd_ch       (o_upd_rd_ch),
      .i_upd_rd_gnt      (i_upd_rd_gnt),
      .i_upd_rdata       (i_upd_rdata),
      .o_active_rd_req   (o_active_rd_req),
      .o_active_rd_ch    (o_active_rd_ch),
      .i_active_rd_gnt   (i_active_rd_gnt),
      .i_active_rdata    (i_active_rdata),
      .o_active_wr_req   (o_active_wr_req),
      .o_active_wr_ch    (o_active_wr_ch),
      .o_active_wdata    (o_active_wdata),
      .i_active_wr_gnt   (i_active_wr_gnt),
      .o_shadow_rd_req   (o_shadow_rd_req),
      .o_shadow_rd_ch    (o_shadow_rd_ch),
      .i_shadow_rd_gnt   (i_shadow_rd_gnt),
      .i_shadow_rdata    (i_shadow_rdata),
      .o_queue_rd        (o_queue_rd),
      .o_queue_rd_ch     (o_queue_rd_ch),
      .i_queue_rdata     (i_queue_rdata),
      .o_pass_valid      (o_pass_valid),
      .i_pass_ready      (i_pass_ready),
      .o_pass            (o_pass)
  );

  // Write-back
  assign done_local  = LOCAL_W'(i_done.ch >> ENG_SHIFT);
  assign o_ctx_wr    = i_done_valid;
  assign o_ctx_wr_ch = done_local;
  assign o_ctx_wdata = i_done.ctx;
  assign o_copy_req  = done_valid_r && done_info_r.commit_applied;
  assign o_copy_ch   = done_local_r;

  // The context goes to its bank at once, and the channel state follows a
  // cycle later from registered fields, to keep the engine's output off the
  // per-channel update logic.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      done_local_r <= '0;
      done_info_r  <= '0;
    end else begin
      done_valid_r <= i_done_valid;
      if (i_done_valid) begin
        done_local_r               <= done_local;
        done_info_r.dumped         <= i_done.dumped;
        done_info_r.commit_applied <= i_done.commit_applied;
        done_info_r.stop           <= i_done.stop;
        done_info_r.cfg_ver        <= i_done.ctx.cfg_ver;
        done_info_r.epoch          <= i_done.ctx.epoch;
        done_info_r.snap_valid     <= i_done.snap_valid;
        done_info_r.snap_slot      <= i_done.snap_slot;
        done_info_r.snap_taken     <= i_done.snap_taken;
        done_info_r.snap_late      <= i_done.snap_late;
        done_info_r.snap_overrun   <= i_done.snap_overrun;
        done_info_r.snap           <= i_done.snap;
      end
    end
  end

  // Per-channel events
  always_comb begin
    for (int l = 0; l < CPE; l++) begin
      logic              port_stop;
      logic              lock_stop;
      logic              start_flight;
      logic [PORT_W-1:0] start_port;
      decide_hit[l] = decided && cur == LOCAL_W'(l);
      start_flight = inflight_r[l] && (start_pass_r[l] || (decide_hit[l] && hdr_start));
      start_port = start_pass_r[l] ? pass_port_r[l] : hdr_port;
      port_stop = (run_r[l] && 32'(run_port_r[l]) < NUM_PORTS &&
                   port_bit(MAX_PORTS'(i_port_down), run_port_r[l], NUM_PORTS)) ||
          (start_flight && 32'(start_port) < NUM_PORTS &&
           port_bit(MAX_PORTS'(i_port_down), start_port, NUM_PORTS));
      done_hit[l] = done_valid_r && done_local_r == LOCAL_W'(l);
      abort_hit[l] = aborted && cur == LOCAL_W'(l);
      upd_hit[l] = i_upd_valid && i_upd_ch == LOCAL_W'(l);
      // A lock stop arrives with the update, between passes, and leaves a
      // channel that is already stopped alone
      lock_stop = upd_hit[l] && i_upd_stop && run_r[l];
      stop_req[l] = i_stop_host[l] || port_stop || i_stop_cfg[l] || lock_stop;
      stop_req_flush[l] = port_stop || i_stop_cfg[l] || lock_stop;
      if (i_stop_host[l]) stop_req_reason[l] = STOP_HOST;
      else if (port_stop) stop_req_reason[l] = STOP_PORT;
      else if (i_stop_cfg[l]) stop_req_reason[l] = STOP_CONFIG;
      else stop_req_reason[l] = STOP_LOCK;

      // A stop counts after a tic when the time base has already passed it.
      // A lock stop ends the run at the pass after its dump, so it never does.
      stop_req_after[l] = stop_req_reason[l] == STOP_LOCK ? '0 : i_tic_passed;
    end
  end

  // Channel state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r              <= '0;
      reason_r           <= {CPE{STOP_NONE}};
      overrun_r          <= '0;
      next_blk_r         <= '0;
      run_port_r         <= '0;
      cfg_ver_r          <= '0;
      epoch_r            <= '0;
      dumps_r            <= '0;
      inflight_r         <= '0;
      settle_r           <= '0;
      upd_out_r          <= '0;
      upd_pend_r         <= '0;
      stop_pend_r        <= '0;
      stop_pend_reason_r <= {CPE{STOP_NONE}};
      stop_pend_after_r  <= '0;
      stopped_after_r    <= '0;
      restart_r          <= '0;
      start_pass_r       <= '0;
      pass_port_r        <= '0;
      stopped_r          <= '0;
      evt_overrun_r      <= 1'b0;
      evt_cfg_error_r    <= 1'b0;
    end else begin
      stopped_r       <= '0;
      evt_overrun_r   <= 1'b0;
      evt_cfg_error_r <= 1'b0;
      for (int l = 0; l < CPE; l++) begin
        if (settle_r[l] != 2'd0) begin
          settle_r[l] <= settle_r[l] - 2'd1;
        end

        // Pick, decide and abort
        if (pick_hit[l]) begin
          inflight_r[l] <= 1'b1;
        end
        if (decide_hit[l]) begin
          next_blk_r[l]   <= next_blk_after;
          start_pass_r[l] <= hdr_start;
          restart_r[l]    <= run_r[l];
          pass_port_r[l]  <= hdr_port;
          upd_pend_r[l]   <= 1'b0;
        end

        // Loop updates
        if (upd_hit[l]) begin
          upd_out_r[l]  <= 1'b0;
          upd_pend_r[l] <= 1'b1;
        end

        if (i_overrun_clr[l]) begin
          overrun_r[l] <= 1'b0;
        end

        if (done_hit[l]) begin
          // Pass end
          inflight_r[l]   <= 1'b0;
          settle_r[l]     <= 2'd3;
          start_pass_r[l] <= 1'b0;
          stop_pend_r[l]  <= 1'b0;
          cfg_ver_r[l]    <= done_info_r.cfg_ver;
          epoch_r[l]      <= done_info_r.epoch;
          if (done_info_r.dumped) begin
            dumps_r[l]   <= dumps_r[l] + 1'b1;
            upd_out_r[l] <= 1'b1;
          end
          if (start_pass_r[l]) begin
            run_r[l]      <= 1'b1;
            run_port_r[l] <= pass_port_r[l];
          end
          if (done_info_r.stop != STOP_NONE) begin
            run_r[l]           <= 1'b0;
            reason_r[l]        <= done_info_r.stop;
            stopped_r[l]       <= 1'b1;
            stopped_after_r[l] <= '0;
            if (done_info_r.stop == STOP_OVERRUN) begin
              overrun_r[l]  <= 1'b1;
              evt_overrun_r <= 1'b1;
            end
            if (done_info_r.stop == STOP_CONFIG) begin
              evt_cfg_error_r <= 1'b1;
            end
          end else if (stop_pend_r[l] || stop_req[l]) begin
            run_r[l]           <= 1'b0;
            reason_r[l]        <= stop_pend_r[l] ? stop_pend_reason_r[l] : stop_req_reason[l];
            stopped_r[l]       <= 1'b1;
            stopped_after_r[l] <= stop_pend_r[l] ? stop_pend_after_r[l] : stop_req_after[l];
          end
        end else if (abort_hit[l]) begin
          // Pick withdrawn before any fetch
          inflight_r[l]  <= 1'b0;
          stop_pend_r[l] <= 1'b0;
          if ((stop_pend_r[l] || stop_req[l]) && run_r[l]) begin
            run_r[l]           <= 1'b0;
            reason_r[l]        <= stop_pend_r[l] ? stop_pend_reason_r[l] : stop_req_reason[l];
            stopped_r[l]       <= 1'b1;
            stopped_after_r[l] <= stop_pend_r[l] ? stop_pend_after_r[l] : stop_req_after[l];
          end
        end else if (stop_req[l]) begin
          // Stop requests wait for the pass in flight
          if (inflight_r[l] || pick_hit[l]) begin
            if (!stop_pend_r[l]) begin
              stop_pend_r[l]        <= 1'b1;
              stop_pend_reason_r[l] <= stop_req_reason[l];
              stop_pend_after_r[l]  <= stop_req_after[l];
            end
          end else if (run_r[l]) begin
            run_r[l]           <= 1'b0;
            reason_r[l]        <= stop_req_reason[l];
            stopped_r[l]       <= 1'b1;
            stopped_after_r[l] <= stop_req_after[l];
          end
        end

        // A stop still waiting when a tic opens was taken before it
        for (int s = 0; s < MEAS_OPEN; s++) begin
          if (i_member_open[s]) begin
            stop_pend_after_r[l][s] <= 1'b0;
          end
        end
      end
    end
  end

  // Tic tokens
  grd_sched_tokens #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_ENGINES(NUM_ENGINES),
      .ENGINE     (ENGINE),
      .CPE        (CPE)
  ) u_tokens (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_port_up         (i_port_up),
      .i_shadow_port     (i_shadow_port),
      .i_queue_count     (i_queue_count),
      .i_queue_head_start(i_queue_head_start),
      .i_queue_head_blk  (i_queue_head_blk),
      .i_run             (run_r),
      .i_start_pass      (start_pass_r),
      .i_inflight        (inflight_r),
      .i_stopped         (stopped_r),
      .i_stopped_after   (stopped_after_r),
      .i_reason          (reason_r),
      .i_restart         (restart_r),
      .i_done_valid      (done_valid_r),
      .i_done_local      (done_local_r),
      .i_done_stop       (done_info_r.stop),
      .i_snap_valid      (done_info_r.snap_valid),
      .i_snap_slot       (done_info_r.snap_slot),
      .i_snap_taken      (done_info_r.snap_taken),
      .i_snap_late       (done_info_r.snap_late),
      .i_snap_overrun    (done_info_r.snap_overrun),
      .i_snap            (done_info_r.snap),
      .i_member_pending  (i_member_pending),
      .i_member_point    (i_member_point),
      .i_snap_blk        (i_snap_blk),
      .o_owed            (owed),
      .o_member_valid    (o_member_valid),
      .o_member_count    (o_member_count),
      .o_token_valid     (o_token_valid),
      .o_token           (o_token),
      .i_token_room      (i_token_room)
  );

  // Runs started, for the loop fields of the measurements
  always_comb begin
    for (int l = 0; l < CPE; l++) begin
      o_start[l] = decide_hit[l] && hdr_start;
    end
  end

  // Outputs
  //
  // The queue is flushed in the cycle the stop is decided, so a START taken in
  // the next cycle, when the channel already shows as stopping, stays queued.
  always_comb begin
    for (int l = 0; l < CPE; l++) begin
      o_flush[l]       = stop_req_flush[l] || (done_hit[l] && done_info_r.stop != STOP_NONE);
      o_run_view[l]    = (run_r[l] || (inflight_r[l] && start_pass_r[l])) && !stop_pend_r[l];
      o_stop_reason[l] = reason_r[l];
      o_block_lo[l]    = next_blk_r[l][31:0];
    end
  end

  assign o_run           = run_r;
  assign o_run_port      = run_port_r;
  assign o_stopped       = stopped_r;
  assign o_overrun       = overrun_r;
  assign o_cfg_ver       = cfg_ver_r;
  assign o_epoch         = epoch_r;
  assign o_dumps         = dumps_r;
  assign o_evt_overrun   = evt_overrun_r;
  assign o_evt_cfg_error = evt_cfg_error_r;

  // In-flight exclusivity, block order and update checks
  // verilog_format: off
  a_pick_not_in_flight: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(|(inflight_r & pick_hit)))
    else $error("%m: channel picked while already in flight");
  a_done_in_flight: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> ((inflight_r >> done_local) & CPE'(1)) != '0)
    else $error("%m: pass end for a channel that is not in flight");
  a_done_engine: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> 32'(i_done.ch & CH_W'(NUM_ENGINES - 1)) == ENGINE)
    else $error("%m: pass end for a channel of another engine");
  a_start_applied: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid && ((start_pass_r >> done_local) & CPE'(1)) != '0 && i_done.stop == STOP_NONE
          |-> i_done.cmd_applied)
    else $error("%m: START pass ended without applying its command");
  a_upd_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> ((upd_out_r >> i_upd_ch) & CPE'(1)) != '0)
    else $error("%m: loop update for a channel with none outstanding");
  a_overrun_stops: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid_r && done_info_r.snap_valid && done_info_r.snap_overrun |->
          done_info_r.stop != STOP_NONE)
    else $error("%m: pass over the tic's block overran without stopping");
  for (genvar l = 0; l < CPE; l++) begin : g_check
    a_block_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        decide_hit[l] |=> next_blk_r[l] == $past(o_pass.block) + 1'b1)
      else $error("%m: pass did not advance the channel by exactly one block");
    a_block_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !decide_hit[l] |=> $stable(next_blk_r[l]))
      else $error("%m: next block changed without a pass");
    a_head_ahead: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        run_r[l] && !inflight_r[l] && i_queue_count[l] != 2'd0 |-> i_queue_head_blk[l] >= next_blk_r[l])
      else $error("%m: queued command behind the channel's next block");
  end
  // verilog_format: on

endmodule
