// Channel control: schedulers, context banks, configuration store and commands
//
// Each engine has its own scheduler and context bank and serves channels
// c = e, e + E, e + 2E and so on. The configuration store and the command port
// are shared and keep one bank per engine inside. This module also decodes the
// channel status registers and routes the other register pages.
module grd_chan
  import grd_pkg::*;
#(
    parameter int NUM_PORTS    = SMALL_PORTS,
    parameter int NUM_CHANNELS = SMALL_CHANNELS,
    parameter int NUM_ENGINES  = SMALL_ENGINES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Front end
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input logic [NUM_PORTS-1:0]                i_port_up,
    input logic [NUM_PORTS-1:0]                i_port_down,
    input logic                                i_tic,
    input logic [SMP_IDX_W-1:0]                i_tic_index,
    input logic [SMP_IDX_W-1:0]                i_time,

    // Engines
    output logic      [NUM_ENGINES-1:0] o_pass_valid,
    input  logic      [NUM_ENGINES-1:0] i_pass_ready,
    output pass_in_t  [NUM_ENGINES-1:0] o_pass,
    input  logic      [NUM_ENGINES-1:0] i_done_valid,
    input  pass_out_t [NUM_ENGINES-1:0] i_done,

    // Loop updates
    input logic      i_upd_valid,
    input loop_upd_t i_upd,

    // Commands from the ring and the acquisition hand-off
    input  logic     i_ext_cmd_valid,
    output logic     o_ext_cmd_ready,
    input  cmd_t     i_ext_cmd,
    output cmd_rsp_t o_ext_cmd_rsp,

    // Measurements: tics opened, membership, tokens and runs started
    input  logic                                             i_meas_open,
    input  logic                                             i_meas_open_slot,
    input  logic        [   SMP_IDX_W-1:0]                   i_meas_open_index,
    output logic        [   MEAS_OPEN-1:0]                   o_member_valid,
    output logic        [   MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] o_member_count,
    output logic        [ NUM_ENGINES-1:0]                   o_token_valid,
    output meas_token_t [ NUM_ENGINES-1:0]                   o_token,
    input  logic        [ NUM_ENGINES-1:0]                   i_token_room,
    output logic        [NUM_CHANNELS-1:0]                   o_start,

    // Events
    output logic o_evt_overrun,
    output logic o_evt_cfg_error,
    output logic o_evt_cmd_reject,
    output logic o_evt_frozen_write
);

  localparam int CPE = NUM_CHANNELS / NUM_ENGINES;
  localparam int LOCAL_W = $clog2(CPE);
  localparam int ENG_SHIFT = $clog2(NUM_ENGINES);
  localparam int CH_IDX_W = $clog2(NUM_CHANNELS);
  localparam logic [5:0] PAGE_COMMAND = 6'h05;
  localparam logic [5:0] PAGE_COMMIT = 6'h06;
  localparam logic [1:0] STATUS_STATE = 2'd0;
  localparam logic [1:0] STATUS_EPOCH = 2'd1;
  localparam logic [1:0] STATUS_DUMPS = 2'd2;
  localparam int STATE_OVERRUN_BIT = 10;
  localparam int UP_SETTLE = 3;

  // Register routing
  reg_req_t                                                         vtrk_req;
  reg_req_t                                                         cfg_req;
  reg_rsp_t                                                         vtrk_rsp;
  reg_rsp_t                                                         cfg_rsp;
  reg_rsp_t                                                         local_rsp_r;
  logic                                                             req_status;
  logic      [    CH_IDX_W-1:0]                                     status_ch;
  logic                                                             status_ch_ok;
  logic      [NUM_CHANNELS-1:0]                                     overrun_clr;

  // Channel-indexed state
  logic      [NUM_CHANNELS-1:0]                                     run;
  logic      [NUM_CHANNELS-1:0]                                     run_view;
  logic      [NUM_CHANNELS-1:0]                                     stopped;
  logic      [NUM_CHANNELS-1:0][      PORT_W-1:0]                   run_port;
  logic      [NUM_CHANNELS-1:0][             2:0]                   stop_reason;
  logic      [NUM_CHANNELS-1:0]                                     overrun;
  logic      [NUM_CHANNELS-1:0][             1:0]                   cfg_ver;
  logic      [NUM_CHANNELS-1:0][     EPOCH_W-1:0]                   epoch;
  logic      [NUM_CHANNELS-1:0][            31:0]                   dumps;
  logic      [NUM_CHANNELS-1:0][            31:0]                   block_lo;
  logic      [NUM_CHANNELS-1:0]                                     flush;
  logic      [NUM_CHANNELS-1:0]                                     armed;
  logic      [NUM_CHANNELS-1:0]                                     frozen;
  logic      [NUM_CHANNELS-1:0]                                     copy_pend;
  logic      [NUM_CHANNELS-1:0][   SMP_IDX_W-1:0]                   commit_tic;
  logic      [NUM_CHANNELS-1:0]                                     shadow_valid;
  logic      [NUM_CHANNELS-1:0][      PORT_W-1:0]                   shadow_port;
  logic      [NUM_CHANNELS-1:0][  CODE_LEN_W-1:0]                   shadow_len;
  logic      [NUM_CHANNELS-1:0]                                     stop_cfg;
  logic      [NUM_CHANNELS-1:0][             1:0]                   queue_count;
  logic      [NUM_CHANNELS-1:0]                                     queue_head_start;
  logic      [NUM_CHANNELS-1:0][   BLK_IDX_W-1:0]                   queue_head_blk;
  logic      [NUM_CHANNELS-1:0]                                     stop_host;

  // Engine-indexed ports
  logic      [ NUM_ENGINES-1:0]                                     active_rd_req;
  logic      [ NUM_ENGINES-1:0][     LOCAL_W-1:0]                   active_rd_ch;
  logic      [ NUM_ENGINES-1:0]                                     active_rd_gnt;
  chan_cfg_t [ NUM_ENGINES-1:0]                                     active_rdata;
  logic      [ NUM_ENGINES-1:0]                                     active_wr_req;
  logic      [ NUM_ENGINES-1:0][     LOCAL_W-1:0]                   active_wr_ch;
  chan_cfg_t [ NUM_ENGINES-1:0]                                     active_wdata;
  logic      [ NUM_ENGINES-1:0]                                     active_wr_gnt;
  logic      [ NUM_ENGINES-1:0]                                     shadow_rd_req;
  logic      [ NUM_ENGINES-1:0][     LOCAL_W-1:0]                   shadow_rd_ch;
  logic      [ NUM_ENGINES-1:0]                                     shadow_rd_gnt;
  chan_cfg_t [ NUM_ENGINES-1:0]                                     shadow_rdata;
  logic      [ NUM_ENGINES-1:0]                                     copy_req;
  logic      [ NUM_ENGINES-1:0][     LOCAL_W-1:0]                   copy_ch;
  logic      [ NUM_ENGINES-1:0]                                     queue_rd;
  logic      [ NUM_ENGINES-1:0][     LOCAL_W-1:0]                   queue_rd_ch;
  cmd_t      [ NUM_ENGINES-1:0]                                     queue_rdata;
  logic      [ NUM_ENGINES-1:0]                                     evt_overrun;
  logic      [ NUM_ENGINES-1:0]                                     evt_cfg_error;
  logic                                                             cfg_evt_cfg_error;
  logic                                                             upd_ok;
  logic      [        CH_W-1:0]                                     upd_ch;
  logic      [       ENG_W-1:0]                                     upd_bank;
  logic      [     LOCAL_W-1:0]                                     upd_local;

  // Come-up index of each port and whether it is in place
  logic      [   NUM_PORTS-1:0][   SMP_IDX_W-1:0]                   up_index_r;
  logic      [   NUM_PORTS-1:0][   UP_SETTLE-1:0]                   up_hist_r;
  logic      [   NUM_PORTS-1:0]                                     port_settled;

  // Tic membership
  logic      [   MEAS_OPEN-1:0]                                     pending_r;
  logic      [   MEAS_OPEN-1:0]                                     pending_nxt;
  logic      [   MEAS_OPEN-1:0][   SMP_IDX_W-1:0]                   tic_index_r;
  logic      [   MEAS_OPEN-1:0][   BLK_IDX_W-1:0]                   snap_blk;
  logic      [   MEAS_OPEN-1:0][  MEAS_VEC_W-1:0]                   snap_vec;
  logic      [   MEAS_OPEN-1:0][   NUM_PORTS-1:0]                   above_r;
  logic      [   MEAS_OPEN-1:0]                                     time_above_r;
  logic      [   MEAS_OPEN-1:0]                                     passed_r;
  logic      [   MEAS_OPEN-1:0][             1:0]                   wait_r;
  logic      [   MEAS_OPEN-1:0]                                     written;
  logic      [   MEAS_OPEN-1:0]                                     member_point;
  logic      [   MEAS_OPEN-1:0]                                     tic_passed;
  logic      [   MEAS_OPEN-1:0]                                     opening;
  logic                                                             gate_valid_r;
  logic      [   BLK_IDX_W-1:0]                                     gate_blk_r;
  logic      [ NUM_ENGINES-1:0][   MEAS_OPEN-1:0]                   member_valid_eng;
  logic      [ NUM_ENGINES-1:0][   MEAS_OPEN-1:0][MEAS_COUNT_W-1:0] member_count_eng;
  logic      [   MEAS_OPEN-1:0]                                     member_valid_r;
  logic      [   MEAS_OPEN-1:0][MEAS_COUNT_W-1:0]                   member_count_r;

  // Register pages
  assign req_status = i_reg_req.valid && i_reg_req.addr[11:10] == 2'b01;
  assign status_ch = CH_IDX_W'(i_reg_req.addr[9:2]);
  assign status_ch_ok = 32'(i_reg_req.addr[9:2]) < NUM_CHANNELS;

  always_comb begin
    vtrk_req = i_reg_req;
    cfg_req = i_reg_req;
    vtrk_req.valid = i_reg_req.valid && i_reg_req.addr[11:6] == PAGE_COMMAND;
    cfg_req.valid = i_reg_req.valid && (i_reg_req.addr[11:6] == PAGE_COMMIT || i_reg_req.addr[11]);
  end

  // Channel status and unmapped addresses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      local_rsp_r <= '0;
    end else begin
      local_rsp_r <= '0;
      if (i_reg_req.valid && !vtrk_req.valid && !cfg_req.valid) begin
        local_rsp_r.valid <= 1'b1;
        local_rsp_r.error <= req_status && !status_ch_ok;
      end
      if (req_status && status_ch_ok && !i_reg_req.write) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (status_ch == CH_IDX_W'(c)) begin
            case (i_reg_req.addr[1:0])
              STATUS_STATE: begin
                local_rsp_r.rdata[0] <= run[c];
                local_rsp_r.rdata[3:1] <= stop_reason[c];
                local_rsp_r.rdata[4] <= armed[c];
                local_rsp_r.rdata[5] <= frozen[c];
                local_rsp_r.rdata[7:6] <= cfg_ver[c];
                local_rsp_r.rdata[9:8] <= queue_count[c];
                local_rsp_r.rdata[STATE_OVERRUN_BIT] <= overrun[c];
              end
              STATUS_EPOCH: local_rsp_r.rdata <= epoch[c];
              STATUS_DUMPS: local_rsp_r.rdata <= dumps[c];
              default:      local_rsp_r.rdata <= block_lo[c];
            endcase
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      overrun_clr[c] = req_status && status_ch_ok && i_reg_req.write &&
          i_reg_req.addr[1:0] == STATUS_STATE && status_ch == CH_IDX_W'(c) &&
          i_reg_req.wdata[STATE_OVERRUN_BIT];
    end
  end

  // One request is answered by exactly one of the three
  always_comb begin
    o_reg_rsp       = '0;
    o_reg_rsp.valid = local_rsp_r.valid || vtrk_rsp.valid || cfg_rsp.valid;
    o_reg_rsp.error = local_rsp_r.error || vtrk_rsp.error || cfg_rsp.error;
    o_reg_rsp.rdata = local_rsp_r.rdata | vtrk_rsp.rdata | cfg_rsp.rdata;
  end

  // Loop update routing; an update for a channel that does not exist is dropped
  assign upd_ok    = 32'(i_upd.ch) < NUM_CHANNELS;
  assign upd_ch    = i_upd.ch;
  assign upd_bank  = ENG_W'(upd_ch & CH_W'(NUM_ENGINES - 1));
  assign upd_local = LOCAL_W'(upd_ch >> ENG_SHIFT);

  // The write index in the first cycle a port shows up is one past the
  // sample it came up with. A port counts as settled once that index has been
  // held for a few cycles, and not in the cycle of a port down.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_index_r <= '0;
      up_hist_r  <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        up_hist_r[p] <= {up_hist_r[p][UP_SETTLE-2:0], i_port_up[p]};
        if (i_port_up[p] && !up_hist_r[p][0]) begin
          up_index_r[p] <= i_wr_index[p];
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_settled
    assign port_settled[p] = i_port_up[p] && !i_port_down[p] && &up_hist_r[p];
  end

  // Membership point of each open tic, where the schedulers gather its
  // possible members: every port that is up has passed the tic's sample, and
  // so has the time base unless no port is up. The time base holds while every
  // port is down, so waiting for it there would leave the tic open until a
  // port came back. We wait three more cycles, because a START checked
  // against the last write index at or below the tic reaches its queue up to
  // three cycles after the check. The exact cycle decides nothing, since every
  // stop is placed against the tic by the time base when it is taken. A stop
  // counts after the tic once the time base has passed it, even if a failover
  // takes the time base back below the tic for a while.
  always_comb begin
    for (int t = 0; t < MEAS_OPEN; t++) begin
      snap_blk[t] = tic_index_r[t][SMP_IDX_W-1:8];
      snap_vec[t] = tic_index_r[t][7:2];
      written[t] = &(above_r[t] | ~i_port_up) && (time_above_r[t] || !(|i_port_up));
      member_point[t] = pending_r[t] && written[t] && wait_r[t] == 2'd3;
      opening[t] = i_meas_open && i_meas_open_slot == 1'(t);
      tic_passed[t] = !opening[t] && (passed_r[t] || i_time > tic_index_r[t]);
      pending_nxt[t]  = (pending_r[t] && !member_point[t]) ||
          (i_meas_open && i_meas_open_slot == 1'(t));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      tic_index_r  <= '0;
      above_r      <= '0;
      time_above_r <= '0;
      passed_r     <= '0;
      wait_r       <= '0;
      gate_valid_r <= 1'b0;
      gate_blk_r   <= '0;
    end else begin
      pending_r <= pending_nxt;
      for (int t = 0; t < MEAS_OPEN; t++) begin
        if (i_meas_open && i_meas_open_slot == 1'(t)) begin
          tic_index_r[t]  <= i_meas_open_index;
          above_r[t]      <= '0;
          time_above_r[t] <= 1'b0;
          passed_r[t]     <= 1'b0;
          wait_r[t]       <= '0;
        end else begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            above_r[t][p] <= i_wr_index[p] > tic_index_r[t];
          end
          time_above_r[t] <= i_time > tic_index_r[t];
          passed_r[t]     <= tic_passed[t];
          if (!written[t]) begin
            wait_r[t] <= '0;
          end else if (wait_r[t] != 2'd3) begin
            wait_r[t] <= wait_r[t] + 1'b1;
          end
        end
      end

      // Passes over the block of the oldest tic that waits for its
      // membership point are held back. A newer tic never lowers the gate.
      gate_valid_r <= |pending_nxt;
      if (i_meas_open && !(|(pending_r & ~member_point))) begin
        gate_blk_r <= i_meas_open_index[SMP_IDX_W-1:8];
      end else if (|member_point) begin
        for (int t = 0; t < MEAS_OPEN; t++) begin
          if (pending_r[t] && !member_point[t]) begin
            gate_blk_r <= snap_blk[t];
          end
        end
      end
    end
  end

  // Members of each tic over all engines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      member_valid_r <= '0;
      member_count_r <= '0;
    end else begin
      member_valid_r <= member_valid_eng[0];
      for (int t = 0; t < MEAS_OPEN; t++) begin
        logic [MEAS_COUNT_W-1:0] total;
        total = '0;
        for (int e = 0; e < NUM_ENGINES; e++) begin
          total = total + member_count_eng[e][t];
        end
        member_count_r[t] <= total;
      end
    end
  end

  assign o_member_valid = member_valid_r;

  // Every engine reports its members in the same cycle
  logic unused_member_valid;
  assign unused_member_valid = ^member_valid_eng;
  assign o_member_count = member_count_r;

  // Command port
  grd_vtrk #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) u_vtrk (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reg_req         (vtrk_req),
      .o_reg_rsp         (vtrk_rsp),
      .i_ext_cmd_valid   (i_ext_cmd_valid),
      .o_ext_cmd_ready   (o_ext_cmd_ready),
      .i_ext_cmd         (i_ext_cmd),
      .o_ext_cmd_rsp     (o_ext_cmd_rsp),
      .i_wr_index        (i_wr_index),
      .i_port_up         (i_port_up),
      .i_run             (run),
      .i_run_view        (run_view),
      .i_run_port        (run_port),
      .i_shadow_valid    (shadow_valid),
      .i_shadow_port     (shadow_port),
      .i_shadow_len      (shadow_len),
      .i_flush           (flush),
      .i_queue_rd        (queue_rd),
      .i_queue_rd_ch     (queue_rd_ch),
      .o_queue_rdata     (queue_rdata),
      .o_queue_count     (queue_count),
      .o_queue_head_start(queue_head_start),
      .o_queue_head_blk  (queue_head_blk),
      .o_stop_host       (stop_host),
      .o_evt_cmd_reject  (o_evt_cmd_reject)
  );

  // Configuration store
  grd_cfg_store #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES)
  ) u_cfg_store (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reg_req         (cfg_req),
      .o_reg_rsp         (cfg_rsp),
      .i_tic             (i_tic),
      .i_tic_index       (i_tic_index),
      .i_run             (run),
      .i_stopped         (stopped),
      .o_stop_cfg        (stop_cfg),
      .i_active_rd_req   (active_rd_req),
      .i_active_rd_ch    (active_rd_ch),
      .o_active_rd_gnt   (active_rd_gnt),
      .o_active_rdata    (active_rdata),
      .i_active_wr_req   (active_wr_req),
      .i_active_wr_ch    (active_wr_ch),
      .i_active_wdata    (active_wdata),
      .o_active_wr_gnt   (active_wr_gnt),
      .i_shadow_rd_req   (shadow_rd_req),
      .i_shadow_rd_ch    (shadow_rd_ch),
      .o_shadow_rd_gnt   (shadow_rd_gnt),
      .o_shadow_rdata    (shadow_rdata),
      .i_copy_req        (copy_req),
      .i_copy_ch         (copy_ch),
      .o_armed           (armed),
      .o_frozen          (frozen),
      .o_copy_pend       (copy_pend),
      .o_commit_tic      (commit_tic),
      .o_shadow_valid    (shadow_valid),
      .o_shadow_port     (shadow_port),
      .o_shadow_len      (shadow_len),
      .o_evt_cfg_error   (cfg_evt_cfg_error),
      .o_evt_frozen_write(o_evt_frozen_write)
  );

  // Schedulers and context banks
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    logic                                   ctx_rd_req;
    logic      [LOCAL_W-1:0]                ctx_rd_ch;
    logic                                   ctx_rd_gnt;
    chan_ctx_t                              ctx_rdata;
    logic                                   ctx_wr;
    logic      [LOCAL_W-1:0]                ctx_wr_ch;
    chan_ctx_t                              ctx_wdata;
    logic                                   upd_rd_req;
    logic      [LOCAL_W-1:0]                upd_rd_ch;
    logic                                   upd_rd_gnt;
    loop_upd_t                              upd_rdata;
    logic                                   upd_wr;

    // This engine's channels
    logic      [    CPE-1:0]                frozen_eng;
    logic      [    CPE-1:0]                copy_pend_eng;
    logic      [    CPE-1:0][SMP_IDX_W-1:0] commit_tic_eng;
    logic      [    CPE-1:0][   PORT_W-1:0] shadow_port_eng;
    logic      [    CPE-1:0]                stop_cfg_eng;
    logic      [    CPE-1:0][          1:0] queue_count_eng;
    logic      [    CPE-1:0]                queue_head_start_eng;
    logic      [    CPE-1:0][BLK_IDX_W-1:0] queue_head_blk_eng;
    logic      [    CPE-1:0]                stop_host_eng;
    logic      [    CPE-1:0]                flush_eng;
    logic      [    CPE-1:0]                run_eng;
    logic      [    CPE-1:0]                run_view_eng;
    logic      [    CPE-1:0]                stopped_eng;
    logic      [    CPE-1:0][   PORT_W-1:0] run_port_eng;
    logic      [    CPE-1:0][          2:0] stop_reason_eng;
    logic      [    CPE-1:0]                overrun_eng;
    logic      [    CPE-1:0]                overrun_clr_eng;
    logic      [    CPE-1:0][          1:0] cfg_ver_eng;
    logic      [    CPE-1:0][  EPOCH_W-1:0] epoch_eng;
    logic      [    CPE-1:0][         31:0] dumps_eng;
    logic      [    CPE-1:0][         31:0] block_lo_eng;
    logic      [    CPE-1:0]                start_eng;

    for (genvar l = 0; l < CPE; l++) begin : g_chan
      localparam int C = (l << ENG_SHIFT) | e;
      assign frozen_eng[l]           = frozen[C];
      assign copy_pend_eng[l]        = copy_pend[C];
      assign commit_tic_eng[l]       = commit_tic[C];
      assign shadow_port_eng[l]      = shadow_port[C];
      assign stop_cfg_eng[l]         = stop_cfg[C];
      assign queue_count_eng[l]      = queue_count[C];
      assign queue_head_start_eng[l] = queue_head_start[C];
      assign queue_head_blk_eng[l]   = queue_head_blk[C];
      assign stop_host_eng[l]        = stop_host[C];
      assign overrun_clr_eng[l]      = overrun_clr[C];
      assign flush[C]                = flush_eng[l];
      assign run[C]                  = run_eng[l];
      assign run_view[C]             = run_view_eng[l];
      assign stopped[C]              = stopped_eng[l];
      assign run_port[C]             = run_port_eng[l];
      assign stop_reason[C]          = stop_reason_eng[l];
      assign overrun[C]              = overrun_eng[l];
      assign cfg_ver[C]              = cfg_ver_eng[l];
      assign epoch[C]                = epoch_eng[l];
      assign dumps[C]                = dumps_eng[l];
      assign block_lo[C]             = block_lo_eng[l];
      assign o_start[C]              = start_eng[l];
    end

    assign upd_wr = i_upd_valid && upd_ok && upd_bank == ENG_W'(e);

    grd_sched #(
        .NUM_PORTS   (NUM_PORTS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .NUM_ENGINES (NUM_ENGINES),
        .ENGINE      (e)
    ) u_sched (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_wr_index        (i_wr_index),
        .i_port_up         (i_port_up),
        .i_port_down       (i_port_down),
        .i_port_settled    (port_settled),
        .i_up_index        (up_index_r),
        .i_time            (i_time),
        .o_pass_valid      (o_pass_valid[e]),
        .i_pass_ready      (i_pass_ready[e]),
        .o_pass            (o_pass[e]),
        .i_done_valid      (i_done_valid[e]),
        .i_done            (i_done[e]),
        .i_upd_valid       (upd_wr),
        .i_upd_ch          (upd_local),
        .i_upd_stop        (i_upd.stop),
        .o_ctx_rd_req      (ctx_rd_req),
        .o_ctx_rd_ch       (ctx_rd_ch),
        .i_ctx_rd_gnt      (ctx_rd_gnt),
        .i_ctx_rdata       (ctx_rdata),
        .o_ctx_wr          (ctx_wr),
        .o_ctx_wr_ch       (ctx_wr_ch),
        .o_ctx_wdata       (ctx_wdata),
        .o_upd_rd_req      (upd_rd_req),
        .o_upd_rd_ch       (upd_rd_ch),
        .i_upd_rd_gnt      (upd_rd_gnt),
        .i_upd_rdata       (upd_rdata),
        .o_active_rd_req   (active_rd_req[e]),
        .o_active_rd_ch    (active_rd_ch[e]),
        .i_active_rd_gnt   (active_rd_gnt[e]),
        .i_active_rdata    (active_rdata[e]),
        .o_active_wr_req   (active_wr_req[e]),
        .o_active_wr_ch    (active_wr_ch[e]),
        .o_active_wdata    (active_wdata[e]),
        .i_active_wr_gnt   (active_wr_gnt[e]),
        .o_shadow_rd_req   (shadow_rd_req[e]),
        .o_shadow_rd_ch    (shadow_rd_ch[e]),
        .i_shadow_rd_gnt   (shadow_rd_gnt[e]),
        .i_shadow_rdata    (shadow_rdata[e]),
        .o_copy_req        (copy_req[e]),
        .o_copy_ch         (copy_ch[e]),
        .i_frozen          (frozen_eng),
        .i_copy_pend       (copy_pend_eng),
        .i_commit_tic      (commit_tic_eng),
        .i_shadow_port     (shadow_port_eng),
        .i_stop_cfg        (stop_cfg_eng),
        .i_queue_count     (queue_count_eng),
        .i_queue_head_start(queue_head_start_eng),
        .i_queue_head_blk  (queue_head_blk_eng),
        .o_queue_rd        (queue_rd[e]),
        .o_queue_rd_ch     (queue_rd_ch[e]),
        .i_queue_rdata     (queue_rdata[e]),
        .i_stop_host       (stop_host_eng),
        .o_flush           (flush_eng),
        .o_run             (run_eng),
        .o_run_view        (run_view_eng),
        .o_stopped         (stopped_eng),
        .o_run_port        (run_port_eng),
        .o_stop_reason     (stop_reason_eng),
        .o_overrun         (overrun_eng),
        .i_overrun_clr     (overrun_clr_eng),
        .o_cfg_ver         (cfg_ver_eng),
        .o_epoch           (epoch_eng),
        .o_dumps           (dumps_eng),
        .o_block_lo        (block_lo_eng),
        .i_gate_valid      (gate_valid_r),
        .i_gate_blk        (gate_blk_r),
        .i_member_open     (opening),
        .i_member_pending  (pending_r),
        .i_member_point    (member_point),
        .i_tic_passed      (tic_passed),
        .i_snap_blk        (snap_blk),
        .i_snap_vec        (snap_vec),
        .o_member_valid    (member_valid_eng[e]),
        .o_member_count    (member_count_eng[e]),
        .o_token_valid     (o_token_valid[e]),
        .o_token           (o_token[e]),
        .i_token_room      (i_token_room[e]),
        .o_start           (start_eng),
        .o_evt_overrun     (evt_overrun[e]),
        .o_evt_cfg_error   (evt_cfg_error[e])
    );

    grd_ctx_store #(
        .CHANNELS(CPE)
    ) u_ctx_store (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_ctx_rd_req(ctx_rd_req),
        .i_ctx_rd_ch (ctx_rd_ch),
        .o_ctx_rd_gnt(ctx_rd_gnt),
        .o_ctx_rdata (ctx_rdata),
        .i_ctx_wr    (ctx_wr),
        .i_ctx_wr_ch (ctx_wr_ch),
        .i_ctx_wdata (ctx_wdata),
        .i_upd_wr    (upd_wr),
        .i_upd_wr_ch (upd_local),
        .i_upd_wdata (i_upd),
        .i_upd_rd_req(upd_rd_req),
        .i_upd_rd_ch (upd_rd_ch),
        .o_upd_rd_gnt(upd_rd_gnt),
        .o_upd_rdata (upd_rdata)
    );
  end

  assign o_evt_overrun   = |evt_overrun;
  assign o_evt_cfg_error = |evt_cfg_error || cfg_evt_cfg_error;

  // Build limits and the register handshake
  // verilog_format: off
  if (NUM_CHANNELS % NUM_ENGINES != 0 || (1 << ENG_SHIFT) != NUM_ENGINES ||
      NUM_CHANNELS > MAX_CHANNELS) begin : g_bad_build
    $error("grd_chan: NUM_ENGINES must be a power of two dividing NUM_CHANNELS");
  end
  a_one_response: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(local_rsp_r.valid) + 32'(vtrk_rsp.valid) + 32'(cfg_rsp.valid) <= 1)
    else $error("%m: two register responses in one cycle");
  for (genvar e = 1; e < NUM_ENGINES; e++) begin : g_member_check
    a_member_together: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        member_valid_eng[e] == member_valid_eng[0])
      else $error("%m: engines reported their members in different cycles");
  end
  a_open_free: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_open |-> !pending_r[i_meas_open_slot])
    else $error("%m: tic opened in a slot that waits for its membership point");
  a_upd_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_valid |-> 32'(i_upd.ch) < NUM_CHANNELS)
    else $error("%m: loop update for a channel past NUM_CHANNELS");
  // verilog_format: on

endmodule
