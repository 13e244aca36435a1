// Pass scheduler of one engine
//
// The engine's channels take turns in round robin. A channel is eligible when
// it is running (or stopped with a START at the head of its queue), its next
// block is complete, it has no loop update outstanding, no configuration copy
// pending, and it is not in flight from its pick until its write-back. The
// picked pass is checked again against live state, then its context, active
// configuration, shadow, queued command and loop update are fetched and held
// for the engine, which can take it while the previous pass still streams.
module grd_sched
  import grd_pkg::*;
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

    // Engine
    output logic      o_pass_valid,
    input  logic      i_pass_ready,
    output pass_in_t  o_pass,
    input  logic      i_done_valid,
    input  pass_out_t i_done,

    // Loop updates returned for this engine's channels
    input logic               i_upd_valid,
    input logic [LOCAL_W-1:0] i_upd_ch,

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

    // Events
    output logic o_evt_overrun,
    output logic o_evt_cfg_error
);

  localparam int ENG_SHIFT = $clog2(NUM_ENGINES);
  localparam int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int BLK_HALF = BLK_IDX_W / 2;

  // Pass-end fields the channel state needs, registered off the engine
  typedef struct packed {
    logic               dumped;
    logic               commit_applied;
    stop_reason_e       stop;
    logic [1:0]         cfg_ver;
    logic [EPOCH_W-1:0] epoch;
  } done_info_t;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_SELECT,
    BUILD_COMPARE,
    BUILD_DECIDE,
    BUILD_FETCH,
    BUILD_READY
  } build_state_e;

  // Per-channel state
  logic         [NUM_PORTS-1:0][BLK_IDX_W-1:0] wr_blk_r;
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
  logic         [      CPE-1:0]                start_pass_r;
  logic         [      CPE-1:0][   PORT_W-1:0] pass_port_r;
  logic         [      CPE-1:0]                complete_r;
  logic         [      CPE-1:0]                above_hi_r;
  logic         [      CPE-1:0]                equal_hi_r;
  logic         [      CPE-1:0]                above_lo_r;
  logic         [      CPE-1:0][          1:0] settle_r;
  logic         [      CPE-1:0]                elig_r;
  logic         [      CPE-1:0]                stopped_r;
  logic                                        evt_overrun_r;
  logic                                        evt_cfg_error_r;

  // Per-channel events of this cycle
  logic         [      CPE-1:0]                done_hit;
  logic         [      CPE-1:0]                abort_hit;
  logic         [      CPE-1:0]                pick_hit;
  logic         [      CPE-1:0]                decide_hit;
  logic         [      CPE-1:0]                upd_hit;
  logic         [      CPE-1:0]                stop_req;
  stop_reason_e [      CPE-1:0]                stop_req_reason;
  logic         [      CPE-1:0]                stop_req_flush;
  logic         [      CPE-1:0]                elig_nxt;
  logic         [      CPE-1:0]                complete_nxt;
  logic         [      CPE-1:0]                above_hi_nxt;
  logic         [      CPE-1:0]                equal_hi_nxt;
  logic         [      CPE-1:0]                above_lo_nxt;

  // Round-robin pick
  logic         [      CPE-1:0]                rr_mask_r;
  logic         [      CPE-1:0]                masked;
  logic         [      CPE-1:0]                candidates;
  logic         [      CPE-1:0]                pick_onehot;
  logic         [  LOCAL_W-1:0]                pick_local;

  // Pass build
  build_state_e                                state_r;
  logic         [  LOCAL_W-1:0]                cur_r;
  logic                                        sel_run_r;
  logic         [BLK_IDX_W-1:0]                sel_blk_r;
  logic         [BLK_IDX_W-1:0]                sel_head_blk_r;
  logic                                        sel_head_start_r;
  logic                                        sel_queued_r;
  logic         [   PORT_W-1:0]                sel_run_port_r;
  logic         [   PORT_W-1:0]                sel_shadow_port_r;
  logic         [BLK_IDX_W-1:0]                decide_blk;
  logic                                        head_in_block;
  logic                                        decide_start;
  logic         [   PORT_W-1:0]                decide_port;
  logic                                        decide_complete;
  logic                                        cmp_in_block_r;
  logic                                        sel_run_port_ok_r;
  logic                                        sel_shadow_port_ok_r;
  logic         [BLK_IDX_W-1:0]                sel_run_wr_blk_r;
  logic         [BLK_IDX_W-1:0]                sel_shadow_wr_blk_r;
  logic                                        cmp_run_complete_r;
  logic                                        cmp_start_complete_r;
  logic                                        run_complete;
  logic                                        start_complete;
  logic                                        decide_ok;
  logic                                        decide_commit;
  logic                                        decide_upd;
  logic         [BLK_IDX_W-1:0]                hdr_blk_r;
  logic                                        hdr_hit_r;
  logic                                        hdr_start_r;
  logic                                        hdr_commit_r;
  logic                                        hdr_upd_r;
  logic         [   PORT_W-1:0]                hdr_port_r;
  logic                                        need_ctx_r;
  logic                                        need_upd_r;
  logic                                        need_active_r;
  logic                                        need_shadow_r;
  logic                                        need_active_wr_r;
  logic                                        shadow_capture_r;
  logic                                        taken_r;
  logic                                        queue_rd_r;
  logic                                        decided_r;
  logic                                        aborted_r;
  logic         [BLK_IDX_W-1:0]                next_blk_after;
  chan_cfg_t                                   shadow_r;
  logic                                        pass_take;
  logic                                        build_end;
  logic         [  LOCAL_W-1:0]                done_local;
  logic         [  LOCAL_W-1:0]                done_local_r;
  logic                                        done_valid_r;
  done_info_t                                  done_info_r;

  // Current channel
  logic                                        cur_run;
  logic         [BLK_IDX_W-1:0]                cur_next_blk;
  logic         [BLK_IDX_W-1:0]                cur_head_blk;
  logic                                        cur_head_start;
  logic         [          1:0]                cur_count;
  logic         [   PORT_W-1:0]                cur_run_port;
  logic         [   PORT_W-1:0]                cur_shadow_port;
  logic                                        cur_frozen;
  logic                                        cur_upd_pend;
  logic         [          1:0]                cur_cfg_ver;
  logic         [SMP_IDX_W-1:0]                cur_commit_tic;

  // Write index in blocks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_blk_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        wr_blk_r[p] <= i_wr_index[p][SMP_IDX_W-1:8];
      end
    end
  end

  // Eligibility
  //
  // The block compare is split over two registered stages, so it lags the
  // channel state by two cycles. A channel waits out that lag after each pass
  // end, and the decide step repeats the compare on live state anyway.
  always_comb begin
    for (int l = 0; l < CPE; l++) begin
      logic [BLK_IDX_W-1:0] blk;
      logic [BLK_IDX_W-1:0] wr_blk;
      logic [   PORT_W-1:0] port;
      logic                 port_ok;
      logic                 waiting;
      blk = run_r[l] ? next_blk_r[l] : i_queue_head_blk[l];
      port = run_r[l] ? run_port_r[l] : i_shadow_port[l];
      port_ok = 32'(port) < NUM_PORTS;
      wr_blk = wr_blk_r[PORT_IDX_W'(port)];
      waiting = !run_r[l] && i_queue_count[l] != 2'd0 && i_queue_head_start[l];
      above_hi_nxt[l] = port_ok && blk[BLK_IDX_W-1:BLK_HALF] < wr_blk[BLK_IDX_W-1:BLK_HALF];
      equal_hi_nxt[l] = port_ok && blk[BLK_IDX_W-1:BLK_HALF] == wr_blk[BLK_IDX_W-1:BLK_HALF];
      above_lo_nxt[l] = blk[BLK_HALF-1:0] < wr_blk[BLK_HALF-1:0];
      complete_nxt[l] = above_hi_r[l] || (equal_hi_r[l] && above_lo_r[l]);
      elig_nxt[l] = (run_r[l] || waiting) && complete_r[l] && settle_r[l] == 2'd0 &&
          !inflight_r[l] && !upd_out_r[l] && !i_copy_pend[l] && !stop_pend_r[l] && !pick_hit[l];
    end
  end

  // Round robin from the channel after the last pick
  assign masked = elig_r & rr_mask_r;
  assign candidates = |masked ? masked : elig_r;
  assign pick_onehot = candidates & (~candidates + 1'b1);

  always_comb begin
    pick_local = '0;
    for (int l = 0; l < CPE; l++) begin
      if (pick_onehot[l]) begin
        pick_local = pick_local | LOCAL_W'(l);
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
      if (state_r == BUILD_IDLE && |elig_r) begin
        rr_mask_r <= ~(pick_onehot | (pick_onehot - 1'b1));
      end
    end
  end

  // The current channel's state, as a mux over the engine's channels
  always_comb begin
    cur_run         = 1'b0;
    cur_next_blk    = '0;
    cur_head_blk    = '0;
    cur_head_start  = 1'b0;
    cur_count       = '0;
    cur_run_port    = '0;
    cur_shadow_port = '0;
    cur_frozen      = 1'b0;
    cur_upd_pend    = 1'b0;
    cur_cfg_ver     = '0;
    cur_commit_tic  = '0;
    for (int l = 0; l < CPE; l++) begin
      if (cur_r == LOCAL_W'(l)) begin
        cur_run         = run_r[l];
        cur_next_blk    = next_blk_r[l];
        cur_head_blk    = i_queue_head_blk[l];
        cur_head_start  = i_queue_head_start[l];
        cur_count       = i_queue_count[l];
        cur_run_port    = run_port_r[l];
        cur_shadow_port = i_shadow_port[l];
        cur_frozen      = i_frozen[l];
        cur_upd_pend    = upd_pend_r[l];
        cur_cfg_ver     = cfg_ver_r[l];
        cur_commit_tic  = i_commit_tic[l];
      end
    end
  end

  // Compare, then decide: the block, whether the queue head falls in it, and
  // whether that block is complete on the port the pass will read. The compares
  // take a stage of their own, and the decide step adds the live queue count
  // and port state. A write index that moved on meanwhile only makes a block
  // more complete, so the one-cycle-old compare is safe.
  assign decide_blk = sel_blk_r;
  assign run_complete = sel_run_port_ok_r && decide_blk < sel_run_wr_blk_r;
  assign start_complete = sel_shadow_port_ok_r && decide_blk < sel_shadow_wr_blk_r;
  assign head_in_block = cmp_in_block_r && cur_count != 2'd0;
  assign decide_start = head_in_block && sel_head_start_r;
  assign decide_port = decide_start ? sel_shadow_port_r : sel_run_port_r;
  assign decide_complete = decide_start ?
      cmp_start_complete_r && i_port_up[PORT_IDX_W'(sel_shadow_port_r)] : cmp_run_complete_r;
  assign decide_ok = (sel_run_r || decide_start) && decide_complete;
  assign decide_commit = cur_frozen && !decide_start;
  assign decide_upd = cur_upd_pend && !decide_start;

  assign pass_take = o_pass_valid && i_pass_ready;
  assign build_end = (taken_r || pass_take) && !(need_active_wr_r && !i_active_wr_gnt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r              <= BUILD_IDLE;
      cur_r                <= '0;
      sel_run_r            <= 1'b0;
      sel_blk_r            <= '0;
      sel_head_blk_r       <= '0;
      sel_head_start_r     <= 1'b0;
      sel_queued_r         <= 1'b0;
      sel_run_port_r       <= '0;
      sel_shadow_port_r    <= '0;
      cmp_in_block_r       <= 1'b0;
      sel_run_port_ok_r    <= 1'b0;
      sel_shadow_port_ok_r <= 1'b0;
      sel_run_wr_blk_r     <= '0;
      sel_shadow_wr_blk_r  <= '0;
      cmp_run_complete_r   <= 1'b0;
      cmp_start_complete_r <= 1'b0;
      hdr_blk_r            <= '0;
      hdr_hit_r            <= 1'b0;
      hdr_start_r          <= 1'b0;
      hdr_commit_r         <= 1'b0;
      hdr_upd_r            <= 1'b0;
      hdr_port_r           <= '0;
      need_ctx_r           <= 1'b0;
      need_upd_r           <= 1'b0;
      need_active_r        <= 1'b0;
      need_shadow_r        <= 1'b0;
      need_active_wr_r     <= 1'b0;
      shadow_capture_r     <= 1'b0;
      taken_r              <= 1'b0;
      queue_rd_r           <= 1'b0;
      decided_r            <= 1'b0;
      aborted_r            <= 1'b0;
      shadow_r             <= '0;
    end else begin
      shadow_capture_r <= o_shadow_rd_req && i_shadow_rd_gnt;
      queue_rd_r <= state_r == BUILD_DECIDE && decide_ok && head_in_block;
      decided_r <= state_r == BUILD_DECIDE && decide_ok;
      aborted_r <= state_r == BUILD_DECIDE && !decide_ok;
      if (shadow_capture_r) begin
        shadow_r <= i_shadow_rdata;
      end
      if (o_ctx_rd_req && i_ctx_rd_gnt) need_ctx_r <= 1'b0;
      if (o_upd_rd_req && i_upd_rd_gnt) need_upd_r <= 1'b0;
      if (o_active_rd_req && i_active_rd_gnt) need_active_r <= 1'b0;
      if (o_shadow_rd_req && i_shadow_rd_gnt) need_shadow_r <= 1'b0;
      if (o_active_wr_req && i_active_wr_gnt) need_active_wr_r <= 1'b0;

      case (state_r)
        BUILD_IDLE: begin
          if (|elig_r) begin
            cur_r   <= pick_local;
            state_r <= BUILD_SELECT;
          end
        end
        BUILD_SELECT: begin
          sel_run_r            <= cur_run;
          sel_blk_r            <= cur_run ? cur_next_blk : cur_head_blk;
          sel_head_blk_r       <= cur_head_blk;
          sel_head_start_r     <= cur_head_start;
          sel_queued_r         <= cur_count != 2'd0;
          sel_run_port_r       <= cur_run_port;
          sel_shadow_port_r    <= cur_shadow_port;
          sel_run_port_ok_r    <= 32'(cur_run_port) < NUM_PORTS;
          sel_run_wr_blk_r     <= wr_blk_r[PORT_IDX_W'(cur_run_port)];
          sel_shadow_port_ok_r <= 32'(cur_shadow_port) < NUM_PORTS;
          sel_shadow_wr_blk_r  <= wr_blk_r[PORT_IDX_W'(cur_shadow_port)];
          state_r              <= BUILD_COMPARE;
        end
        BUILD_COMPARE: begin
          cmp_in_block_r       <= sel_queued_r && sel_head_blk_r == decide_blk;
          cmp_run_complete_r   <= run_complete;
          cmp_start_complete_r <= start_complete;
          state_r              <= BUILD_DECIDE;
        end
        BUILD_DECIDE: begin
          if (decide_ok) begin
            hdr_blk_r        <= decide_blk;
            hdr_hit_r        <= head_in_block;
            hdr_start_r      <= decide_start;
            hdr_commit_r     <= decide_commit;
            hdr_upd_r        <= decide_upd;
            hdr_port_r       <= decide_port;
            need_ctx_r       <= !decide_start;
            need_upd_r       <= decide_upd;
            need_active_r    <= !decide_start;
            need_shadow_r    <= decide_start || decide_commit;
            need_active_wr_r <= decide_start;
            taken_r          <= 1'b0;
            state_r          <= BUILD_FETCH;
          end else begin
            state_r <= BUILD_IDLE;
          end
        end
        BUILD_FETCH: begin
          if (!need_ctx_r && !need_upd_r && !need_active_r && !need_shadow_r && !shadow_capture_r) begin
            state_r <= BUILD_READY;
          end
        end
        BUILD_READY: begin
          if (pass_take) begin
            taken_r <= 1'b1;
          end
          if (build_end) begin
            state_r <= BUILD_IDLE;
          end
        end
        default: state_r <= BUILD_IDLE;
      endcase
    end
  end

  // The channel moves past the block as its pass goes out, in the cycle after
  // the decision, so the pass end has no adder on its path.
  assign next_blk_after  = hdr_blk_r + 1'b1;

  // Fetch requests. The queue head is read and popped in the cycle after the
  // decision, which keeps the decision's compares off the queue's update path.
  assign o_ctx_rd_req    = state_r == BUILD_FETCH && need_ctx_r;
  assign o_ctx_rd_ch     = cur_r;
  assign o_upd_rd_req    = state_r == BUILD_FETCH && need_upd_r;
  assign o_upd_rd_ch     = cur_r;
  assign o_active_rd_req = state_r == BUILD_FETCH && need_active_r;
  assign o_active_rd_ch  = cur_r;
  assign o_shadow_rd_req = state_r == BUILD_FETCH && need_shadow_r;
  assign o_shadow_rd_ch  = cur_r;
  assign o_queue_rd      = queue_rd_r;
  assign o_queue_rd_ch   = cur_r;

  // START makes the shadow active as its pass goes out
  assign o_active_wr_req = state_r == BUILD_READY && need_active_wr_r;
  assign o_active_wr_ch  = cur_r;
  always_comb begin
    o_active_wdata      = shadow_r;
    o_active_wdata.port = hdr_port_r;
  end

  // Pass contents
  assign o_pass_valid = state_r == BUILD_READY && !taken_r;

  always_comb begin
    o_pass           = '0;
    o_pass.ch        = CH_W'((32'(cur_r) << ENG_SHIFT) | ENGINE);
    o_pass.block     = hdr_blk_r;
    o_pass.start_ofs = hdr_start_r ? i_queue_rdata.target[7:0] : 8'd0;
    if (hdr_start_r) begin
      o_pass.ctx.cfg_ver = cur_cfg_ver;
      o_pass.cfg         = shadow_r;
    end else begin
      o_pass.ctx = i_ctx_rdata;
      o_pass.cfg = i_active_rdata;
    end
    o_pass.cfg.port = hdr_port_r;
    if (hdr_commit_r) begin
      o_pass.commit_valid = 1'b1;
      o_pass.commit_tic   = cur_commit_tic;
      o_pass.cfg_new      = shadow_r;
      o_pass.cfg_new.port = hdr_port_r;
    end
    if (hdr_hit_r) begin
      o_pass.cmd_valid = 1'b1;
      o_pass.cmd       = i_queue_rdata;
    end
    if (hdr_upd_r) begin
      o_pass.upd_valid = 1'b1;
      o_pass.upd       = i_upd_rdata;
    end
  end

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
      end
    end
  end

  // Per-channel events
  always_comb begin
    for (int l = 0; l < CPE; l++) begin
      logic              port_stop;
      logic              start_flight;
      logic [PORT_W-1:0] start_port;
      decide_hit[l] = decided_r && cur_r == LOCAL_W'(l);
      start_flight = inflight_r[l] && (start_pass_r[l] || (decide_hit[l] && hdr_start_r));
      start_port = start_pass_r[l] ? pass_port_r[l] : hdr_port_r;
      port_stop = (run_r[l] && 32'(run_port_r[l]) < NUM_PORTS &&
                   i_port_down[PORT_IDX_W'(run_port_r[l])]) ||
          (start_flight && 32'(start_port) < NUM_PORTS && i_port_down[PORT_IDX_W'(start_port)]);
      done_hit[l] = done_valid_r && done_local_r == LOCAL_W'(l);
      abort_hit[l] = aborted_r && cur_r == LOCAL_W'(l);
      pick_hit[l] = state_r == BUILD_IDLE && pick_onehot[l];
      upd_hit[l] = i_upd_valid && i_upd_ch == LOCAL_W'(l);
      stop_req[l] = i_stop_host[l] || port_stop || i_stop_cfg[l];
      stop_req_flush[l] = port_stop || i_stop_cfg[l];
      if (i_stop_host[l]) stop_req_reason[l] = STOP_HOST;
      else if (port_stop) stop_req_reason[l] = STOP_PORT;
      else stop_req_reason[l] = STOP_CONFIG;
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
          start_pass_r[l] <= hdr_start_r;
          pass_port_r[l]  <= hdr_port_r;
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
            run_r[l]     <= 1'b0;
            reason_r[l]  <= done_info_r.stop;
            stopped_r[l] <= 1'b1;
            if (done_info_r.stop == STOP_OVERRUN) begin
              overrun_r[l]  <= 1'b1;
              evt_overrun_r <= 1'b1;
            end
            if (done_info_r.stop == STOP_CONFIG) begin
              evt_cfg_error_r <= 1'b1;
            end
          end else if (stop_pend_r[l] || stop_req[l]) begin
            run_r[l]     <= 1'b0;
            reason_r[l]  <= stop_pend_r[l] ? stop_pend_reason_r[l] : stop_req_reason[l];
            stopped_r[l] <= 1'b1;
          end
        end else if (abort_hit[l]) begin
          // Pick withdrawn before any fetch
          inflight_r[l]  <= 1'b0;
          stop_pend_r[l] <= 1'b0;
          if ((stop_pend_r[l] || stop_req[l]) && run_r[l]) begin
            run_r[l]     <= 1'b0;
            reason_r[l]  <= stop_pend_r[l] ? stop_pend_reason_r[l] : stop_req_reason[l];
            stopped_r[l] <= 1'b1;
          end
        end else if (stop_req[l]) begin
          // Stop requests wait for the pass in flight
          if (inflight_r[l] || pick_hit[l]) begin
            if (!stop_pend_r[l]) begin
              stop_pend_r[l]        <= 1'b1;
              stop_pend_reason_r[l] <= stop_req_reason[l];
            end
          end else if (run_r[l]) begin
            run_r[l]     <= 1'b0;
            reason_r[l]  <= stop_req_reason[l];
            stopped_r[l] <= 1'b1;
          end
        end
      end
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

  // In-flight exclusivity, block order and hand-off checks
  // verilog_format: off
  a_pick_not_in_flight: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == BUILD_IDLE && |elig_r |-> !(|(inflight_r & pick_onehot)))
    else $error("%m: channel picked while already in flight");
  a_done_in_flight: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> ((inflight_r >> done_local) & CPE'(1)) != '0)
    else $error("%m: pass end for a channel that is not in flight");
  a_done_engine: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> 32'(i_done.ch & CH_W'(NUM_ENGINES - 1)) == ENGINE)
    else $error("%m: pass end for a channel of another engine");
  a_running_in_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == BUILD_DECIDE && decide_ok && sel_run_r |-> decide_blk == cur_next_blk)
    else $error("%m: running channel scheduled off its next block");
  a_head_unchanged: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == BUILD_DECIDE && head_in_block |->
          cur_head_blk == sel_head_blk_r &&
          cur_head_start == sel_head_start_r)
    else $error("%m: queue head replaced between the pick and the decision");
  a_start_applied: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid && ((start_pass_r >> done_local) & CPE'(1)) != '0 && i_done.stop == STOP_NONE
          |-> i_done.cmd_applied)
    else $error("%m: START pass ended without applying its command");
  a_upd_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> ((upd_out_r >> i_upd_ch) & CPE'(1)) != '0)
    else $error("%m: loop update for a channel with none outstanding");
  a_pass_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && !i_pass_ready |=> o_pass_valid && $stable(o_pass))
    else $error("%m: pass withdrawn or changed before the engine took it");
  for (genvar l = 0; l < CPE; l++) begin : g_check
    a_block_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        decide_hit[l] |=> next_blk_r[l] == $past(hdr_blk_r) + 1'b1)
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
