// Pass build of one engine's scheduler
//
// The picked channel is checked again against live state: which block its
// pass covers, whether the queue head falls in it and whether the block is
// complete on the port the pass will read. A pass that goes ahead has its
// context, active configuration, shadow, queued command and loop update
// fetched and held for the engine, which can take it while the previous pass
// still streams. A START makes the shadow active as its pass goes out. A START
// whose target lies below the index at which its port last came up is marked
// unwritten, and the engine then treats the pass as an overrun.
module grd_sched_build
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

    // Pick
    output logic                                o_idle,
    input  logic                                i_pick_valid,
    input  logic [  LOCAL_W-1:0]                i_pick_local,
    input  logic [NUM_PORTS-1:0][BLK_IDX_W-1:0] i_lim_blk,
    input  logic [NUM_PORTS-1:0]                i_port_settled,
    input  logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_up_index,

    // Channel state
    input logic [CPE-1:0]                i_run,
    input logic [CPE-1:0][BLK_IDX_W-1:0] i_next_blk,
    input logic [CPE-1:0][   PORT_W-1:0] i_run_port,
    input logic [CPE-1:0]                i_upd_pend,
    input logic [CPE-1:0][          1:0] i_cfg_ver,

    // Queues and configuration state
    input logic [CPE-1:0][          1:0] i_queue_count,
    input logic [CPE-1:0]                i_queue_head_start,
    input logic [CPE-1:0][BLK_IDX_W-1:0] i_queue_head_blk,
    input logic [CPE-1:0][   PORT_W-1:0] i_shadow_port,
    input logic [CPE-1:0]                i_frozen,
    input logic [CPE-1:0][SMP_IDX_W-1:0] i_commit_tic,

    // Open tics: tokens owed, and the block and vector of each tic
    input logic [MEAS_OPEN-1:0][       CPE-1:0] i_owed,
    input logic [MEAS_OPEN-1:0][ BLK_IDX_W-1:0] i_snap_blk,
    input logic [MEAS_OPEN-1:0][MEAS_VEC_W-1:0] i_snap_vec,

    // Decision, to the channel state
    output logic [  LOCAL_W-1:0] o_cur,
    output logic                 o_decided,
    output logic                 o_aborted,
    output logic                 o_start,
    output logic [   PORT_W-1:0] o_port,
    output logic [BLK_IDX_W-1:0] o_next_blk,

    // Stores
    output logic                    o_ctx_rd_req,
    output logic      [LOCAL_W-1:0] o_ctx_rd_ch,
    input  logic                    i_ctx_rd_gnt,
    input  chan_ctx_t               i_ctx_rdata,
    output logic                    o_upd_rd_req,
    output logic      [LOCAL_W-1:0] o_upd_rd_ch,
    input  logic                    i_upd_rd_gnt,
    input  loop_upd_t               i_upd_rdata,
    output logic                    o_active_rd_req,
    output logic      [LOCAL_W-1:0] o_active_rd_ch,
    input  logic                    i_active_rd_gnt,
    input  chan_cfg_t               i_active_rdata,
    output logic                    o_active_wr_req,
    output logic      [LOCAL_W-1:0] o_active_wr_ch,
    output chan_cfg_t               o_active_wdata,
    input  logic                    i_active_wr_gnt,
    output logic                    o_shadow_rd_req,
    output logic      [LOCAL_W-1:0] o_shadow_rd_ch,
    input  logic                    i_shadow_rd_gnt,
    input  chan_cfg_t               i_shadow_rdata,
    output logic                    o_queue_rd,
    output logic      [LOCAL_W-1:0] o_queue_rd_ch,
    input  cmd_t                    i_queue_rdata,

    // Engine
    output logic     o_pass_valid,
    input  logic     i_pass_ready,
    output pass_in_t o_pass
);

  localparam int ENG_SHIFT = $clog2(NUM_ENGINES);
  localparam int BLK_HALF = BLK_IDX_W / 2;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_SELECT,
    BUILD_COMPARE,
    BUILD_DECIDE,
    BUILD_FETCH,
    BUILD_READY
  } build_state_e;

  build_state_e                                state_r;
  logic         [  LOCAL_W-1:0]                cur_r;
  logic         [MAX_PORTS-1:0][BLK_IDX_W-1:0] lim_all;

  // Select and compare
  logic                                        sel_run_r;
  logic         [BLK_IDX_W-1:0]                sel_blk_r;
  logic         [BLK_IDX_W-1:0]                sel_head_blk_r;
  logic                                        sel_head_start_r;
  logic                                        sel_queued_r;
  logic         [   PORT_W-1:0]                sel_run_port_r;
  logic         [   PORT_W-1:0]                sel_shadow_port_r;
  logic                                        sel_run_port_ok_r;
  logic                                        sel_shadow_port_ok_r;
  logic         [BLK_IDX_W-1:0]                sel_run_wr_blk_r;
  logic         [BLK_IDX_W-1:0]                sel_shadow_wr_blk_r;
  logic                                        cmp_in_block_r;
  logic                                        cmp_run_complete_r;
  logic                                        cmp_start_complete_r;
  logic         [BLK_IDX_W-1:0]                sel_up_blk_r;
  logic         [          7:0]                sel_up_ofs_r;
  logic                                        cmp_below_up_r;
  logic                                        cmp_at_up_r;
  logic         [MEAS_OPEN-1:0]                cmp_snap_r;
  logic         [MEAS_OPEN-1:0]                cur_owed;
  logic                                        decide_snap;
  logic                                        decide_snap_slot;

  // Decision
  logic         [BLK_IDX_W-1:0]                decide_blk;
  logic                                        head_in_block;
  logic                                        decide_start;
  logic         [   PORT_W-1:0]                decide_port;
  logic                                        decide_complete;
  logic                                        run_complete;
  logic                                        start_complete;
  logic                                        decide_ok;
  logic                                        decide_commit;
  logic                                        decide_upd;

  // Pass header and fetches
  logic         [BLK_IDX_W-1:0]                hdr_blk_r;
  logic                                        hdr_hit_r;
  logic                                        hdr_start_r;
  logic                                        hdr_commit_r;
  logic                                        hdr_upd_r;
  logic                                        hdr_snap_r;
  logic                                        hdr_snap_slot_r;
  logic                                        hdr_below_up_r;
  logic                                        hdr_at_up_r;
  logic                                        hdr_unwritten_r;
  logic                                        queue_data_r;
  logic                                        unwritten_ready_r;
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
  logic         [ BLK_HALF-1:0]                next_blk_lo_r;
  logic                                        next_blk_carry_r;
  chan_cfg_t                                   shadow_r;
  logic                                        pass_take;
  logic                                        build_end;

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
  logic         [SMP_IDX_W-1:0]                cur_up_index;
  logic         [          8:0]                target_next;

  assign lim_all = (MAX_PORTS * BLK_IDX_W)'(i_lim_blk);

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
    cur_up_index    = '0;
    for (int l = 0; l < CPE; l++) begin
      if (cur_r == LOCAL_W'(l)) begin
        cur_run         = i_run[l];
        cur_next_blk    = i_next_blk[l];
        cur_head_blk    = i_queue_head_blk[l];
        cur_head_start  = i_queue_head_start[l];
        cur_count       = i_queue_count[l];
        cur_run_port    = i_run_port[l];
        cur_shadow_port = i_shadow_port[l];
        cur_frozen      = i_frozen[l];
        cur_upd_pend    = i_upd_pend[l];
        cur_cfg_ver     = i_cfg_ver[l];
        cur_commit_tic  = i_commit_tic[l];
      end
    end

    // Come-up index of the port the START will read, after the shadow port
    // is known
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cur_shadow_port == PORT_W'(p)) begin
        cur_up_index = i_up_index[p];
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
  // A START also waits until its port has been up for a few cycles, so that
  // its come-up index was in place when the pass was selected
  assign decide_complete = decide_start ? cmp_start_complete_r && port_bit(
      MAX_PORTS'(i_port_settled), sel_shadow_port_r, NUM_PORTS
  ) : cmp_run_complete_r;
  assign decide_ok = (sel_run_r || decide_start) && decide_complete;
  assign decide_commit = cur_frozen && !decide_start;
  assign decide_upd = cur_upd_pend && !decide_start;

  // A pass over the block of an open tic takes the snapshot of a member
  always_comb begin
    for (int t = 0; t < MEAS_OPEN; t++) begin
      cur_owed[t] = ((i_owed[t] >> cur_r) & CPE'(1)) != '0;
    end
  end

  assign decide_snap = |(cmp_snap_r & cur_owed);
  assign decide_snap_slot = !(cmp_snap_r[0] && cur_owed[0]);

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
      sel_up_blk_r         <= '0;
      sel_up_ofs_r         <= '0;
      cmp_below_up_r       <= 1'b0;
      cmp_at_up_r          <= 1'b0;
      hdr_below_up_r       <= 1'b0;
      hdr_at_up_r          <= 1'b0;
      hdr_unwritten_r      <= 1'b0;
      queue_data_r         <= 1'b0;
      unwritten_ready_r    <= 1'b0;
      cmp_snap_r           <= '0;
      hdr_snap_r           <= 1'b0;
      hdr_snap_slot_r      <= 1'b0;
      hdr_blk_r            <= '0;
      next_blk_lo_r        <= '0;
      next_blk_carry_r     <= 1'b0;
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
      queue_data_r <= queue_rd_r;
      if (queue_data_r) begin
        hdr_unwritten_r   <= hdr_below_up_r || (hdr_at_up_r && target_next < {1'b0, sel_up_ofs_r});
        unwritten_ready_r <= 1'b1;
      end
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
          if (i_pick_valid) begin
            cur_r   <= i_pick_local;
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
          sel_run_wr_blk_r     <= port_block(lim_all, cur_run_port, NUM_PORTS);
          sel_shadow_port_ok_r <= 32'(cur_shadow_port) < NUM_PORTS;
          sel_shadow_wr_blk_r  <= port_block(lim_all, cur_shadow_port, NUM_PORTS);
          sel_up_blk_r         <= cur_up_index[SMP_IDX_W-1:8];
          sel_up_ofs_r         <= cur_up_index[7:0];
          state_r              <= BUILD_COMPARE;
        end
        BUILD_COMPARE: begin
          cmp_in_block_r       <= sel_queued_r && sel_head_blk_r == decide_blk;
          cmp_run_complete_r   <= run_complete;
          cmp_start_complete_r <= start_complete;
          cmp_below_up_r       <= decide_blk < sel_up_blk_r;
          cmp_at_up_r          <= decide_blk == sel_up_blk_r;
          for (int t = 0; t < MEAS_OPEN; t++) begin
            cmp_snap_r[t] <= decide_blk == i_snap_blk[t];
          end
          state_r <= BUILD_DECIDE;
        end
        BUILD_DECIDE: begin
          if (decide_ok) begin
            hdr_blk_r                         <= decide_blk;
            {next_blk_carry_r, next_blk_lo_r} <= {1'b0, decide_blk[BLK_HALF-1:0]} + 1'b1;
            hdr_hit_r                         <= head_in_block;
            hdr_start_r                       <= decide_start;
            hdr_commit_r                      <= decide_commit;
            hdr_upd_r                         <= decide_upd;
            hdr_snap_r                        <= decide_snap;
            hdr_snap_slot_r                   <= decide_snap_slot;
            hdr_port_r                        <= decide_port;
            hdr_below_up_r                    <= decide_start && cmp_below_up_r;
            hdr_at_up_r                       <= decide_start && cmp_at_up_r;
            hdr_unwritten_r                   <= 1'b0;
            unwritten_ready_r                 <= 1'b0;
            need_ctx_r                        <= !decide_start;
            need_upd_r                        <= decide_upd;
            need_active_r                     <= !decide_start;
            need_shadow_r                     <= decide_start || decide_commit;
            need_active_wr_r                  <= decide_start;
            taken_r                           <= 1'b0;
            state_r                           <= BUILD_FETCH;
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

  // The channel moves past the block in the cycle after the decision. The
  // increment is split at the decision, so only half of it sits before the
  // channel's register.
  assign o_next_blk = {
    hdr_blk_r[BLK_IDX_W-1:BLK_HALF] + (BLK_IDX_W - BLK_HALF)'(next_blk_carry_r), next_blk_lo_r
  };

  assign o_idle = state_r == BUILD_IDLE;
  assign o_cur = cur_r;
  assign o_decided = decided_r;
  assign o_aborted = aborted_r;
  assign o_start = hdr_start_r;
  assign o_port = hdr_port_r;

  // Fetch requests. The queue head is read and popped in the cycle after the
  // decision, which keeps the decision's compares off the queue's update path.
  assign o_ctx_rd_req = state_r == BUILD_FETCH && need_ctx_r;
  assign o_ctx_rd_ch = cur_r;
  assign o_upd_rd_req = state_r == BUILD_FETCH && need_upd_r;
  assign o_upd_rd_ch = cur_r;
  assign o_active_rd_req = state_r == BUILD_FETCH && need_active_r;
  assign o_active_rd_ch = cur_r;
  assign o_shadow_rd_req = state_r == BUILD_FETCH && need_shadow_r;
  assign o_shadow_rd_ch = cur_r;
  assign o_queue_rd = queue_rd_r;
  assign o_queue_rd_ch = cur_r;

  // START makes the shadow active as its pass goes out
  assign o_active_wr_req = state_r == BUILD_READY && need_active_wr_r;
  assign o_active_wr_ch = cur_r;
  always_comb begin
    o_active_wdata      = shadow_r;
    o_active_wdata.port = hdr_port_r;
  end

  // The START's target against the come-up index. The index held is one past
  // the come-up sample, so the target lies below that sample when the target
  // plus one lies below the index held.
  assign target_next  = {1'b0, i_queue_rdata.target[7:0]} + 9'd1;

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
    if (hdr_snap_r) begin
      o_pass.snap_valid = 1'b1;
      o_pass.snap_slot  = hdr_snap_slot_r;
      o_pass.snap_vec   = i_snap_vec[hdr_snap_slot_r];
    end
    o_pass.unwritten = hdr_start_r && hdr_unwritten_r;
  end

  // Decision and hand-off checks
  // verilog_format: off
  a_running_in_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == BUILD_DECIDE && decide_ok && sel_run_r |-> decide_blk == cur_next_blk)
    else $error("%m: running channel scheduled off its next block");
  a_head_unchanged: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == BUILD_DECIDE && head_in_block |->
          cur_head_blk == sel_head_blk_r &&
          cur_head_start == sel_head_start_r)
    else $error("%m: queue head replaced between the pick and the decision");
  a_pass_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && !i_pass_ready |=> o_pass_valid && $stable(o_pass))
    else $error("%m: pass withdrawn or changed before the engine took it");
  a_unwritten_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && hdr_start_r |-> unwritten_ready_r)
    else $error("%m: START pass offered before its come-up check");
  a_unwritten_exact: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_valid && hdr_start_r |->
          o_pass.unwritten == (i_queue_rdata.target + 1'b1 < {sel_up_blk_r, sel_up_ofs_r}))
    else $error("%m: START below the come-up index not marked, or marked above it");
  a_run_above_up: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == BUILD_DECIDE && decide_ok && !decide_start &&
          sel_run_port_ok_r && port_bit(MAX_PORTS'(i_port_settled), sel_run_port_r, NUM_PORTS) |->
          {decide_blk, 8'd0} >= i_up_index[sel_run_port_r])
    else $error("%m: running channel scheduled below its port's come-up index");
  // verilog_format: on

endmodule
