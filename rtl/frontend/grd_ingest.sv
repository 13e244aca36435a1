// Front-end ingest: per-port asynchronous FIFOs and the shared sample pipeline
//
// Each port's samples cross into the core through its own FIFO. One pipeline
// visits the ports in a fixed four-slot round robin and takes at most one
// sample per clock: the head pops the FIFO (or puts in an erased sample for
// each drop the write side reported), then come DC-offset removal, pulse
// blanking, the two notch filters and requantization, and the result goes to
// the sample buffer. In array mode the array head takes whole rounds instead
// and the combiner turns them into beams between blanking and the notches.
module grd_ingest
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic         [NUM_PORTS-1:0]                                i_smp_clk,
    input  logic         [NUM_PORTS-1:0]                                i_smp_rst_n,
    input  logic         [NUM_PORTS-1:0][    RAW_W-1:0]                 i_smp_i,
    input  logic         [NUM_PORTS-1:0][    RAW_W-1:0]                 i_smp_q,
    input  logic                                                        i_time_mark,
    input  port_cfg_t    [NUM_PORTS-1:0]                                i_port_cfg,
    input  logic         [   PORT_W-1:0]                                i_slot,
    input  logic         [NUM_PORTS-1:0]                                i_port_up,
    input  logic         [   PORT_W-1:0]                                i_ref_port,
    input  logic         [SMP_IDX_W-1:0]                                i_time,
    input  logic         [SMP_IDX_W-1:0]                                i_tic_next,
    output logic                                                        o_wr_valid,
    output logic         [   PORT_W-1:0]                                o_wr_port,
    output smp_t                                                        o_wr_smp,
    output logic                                                        o_wr_mark,
    output logic                                                        o_wr_realign,
    output logic                                                        o_wr_up,
    output logic                                                        o_wr_array,
    output logic         [SMP_IDX_W-1:0]                                o_wr_index,
    output logic         [NUM_PORTS-1:0]                                o_port_down,
    input  logic         [NUM_PORTS-1:0]                                i_drift,
    output logic                                                        o_arr_active,
    output logic         [NUM_PORTS-1:0]                                o_evt_overflow,
    output port_status_t [NUM_PORTS-1:0]                                o_status,
    output logic         [NUM_PORTS-1:0][HIST_BINS-1:0][HIST_CNT_W-1:0] o_hist,

    // Array count for the time base
    output logic                 o_arr_time_valid,
    output logic [SMP_IDX_W-1:0] o_arr_time,
    output logic [   PORT_W-1:0] o_arr_count_element,
    output logic                 o_arr_count_live,

    // Array registers, commits and interrupt causes
    input  reg_req_t                                i_arr_reg_req,
    output reg_rsp_t                                o_arr_reg_rsp,
    output logic     [NUM_PORTS-1:0]                o_arr_commit,
    output logic     [NUM_PORTS-1:0][SMP_IDX_W-1:0] o_arr_commit_index,
    output logic                                    o_irq_array_down,
    output logic                                    o_irq_array_limit
);

  localparam int FIFO_DEPTH_LOG2 = 4;
  localparam int FIFO_DEPTH = 1 << FIFO_DEPTH_LOG2;
  localparam int Y_W = ARR_Y_W;
  localparam int LEVEL_SCALE_W = DC_W;
  localparam logic signed [LEVEL_W:0] LEVEL_OFFSET = (LEVEL_W + 1)'(15);

  // An array-off sample is written this many cycles after the head takes it:
  // three head stages, the notches and requantization.
  localparam int WRITE_LAT = 3 + NOTCHES * NOTCH_LAT + 1;

  // The array's port down follows its rounds to the buffer. From the decision,
  // a round's first beam is written BEAM_FIRST_LAT cycles later and its last
  // BEAM_LAST_LAT cycles later. The down reaches the buffer DOWN_DELAY + 1
  // cycles after its decision. Rounds and downs are decided at frame ends and
  // never together, so the down lands after the last beam of a round a frame
  // before it and ahead of the first beam of a round a frame after it.
  localparam int BEAM_FIRST_LAT = 1 + ARRAY_LAT + WRITE_LAT;
  localparam int BEAM_LAST_LAT = TDM_SLOTS + ARRAY_LAT + WRITE_LAT;
  localparam int DOWN_DELAY = ARRAY_LAT + 12;
  localparam int ENABLE_GUARD = 16;
  localparam int DISABLE_GUARD = 32;

  // An array-off sample reaches T this many cycles after the head takes it:
  // the write, the write index and the time base's two. The array head loads
  // its count from T when the enable guard ends, so the guard must outlast
  // every array-off sample in flight.
  localparam int OFF_TIME_LAT = WRITE_LAT + 1 + 2;

  // Ports padded to the four slots, absent ports read as idle
  fe_entry_t   [ TDM_SLOTS-1:0]                                   fifo_data;
  logic        [ TDM_SLOTS-1:0]                                   fifo_valid;
  logic        [ TDM_SLOTS-1:0]                                   fifo_peer_down;
  logic        [ TDM_SLOTS-1:0]                                   port_head_up;
  logic        [ TDM_SLOTS-1:0][DROP_RUN_W-1:0]                   port_inserted;
  logic        [ TDM_SLOTS-1:0]                                   port_lost;
  logic        [ TDM_SLOTS-1:0]                                   come_up;
  logic        [ TDM_SLOTS-1:0]                                   port_await;
  logic        [ TDM_SLOTS-1:0]                                   port_in_reset;
  port_cfg_t   [ TDM_SLOTS-1:0]                                   cfg;
  logic        [ TDM_SLOTS-1:0][      DC_W-1:0]                   port_dc_i;
  logic        [ TDM_SLOTS-1:0][      DC_W-1:0]                   port_dc_q;
  logic        [   NOTCHES-1:0][ NUM_PORTS-1:0][NOTCH_FREQ_W-1:0] notch_freq;
  logic        [ NUM_PORTS-1:0][   NOTCHES-1:0][NOTCH_FREQ_W-1:0] notch_freq_port;

  // Per-port head actions, from the array head or the port's own slot
  logic        [ NUM_PORTS-1:0]                                   port_pop;
  logic        [ NUM_PORTS-1:0]                                   port_insert;
  logic        [ NUM_PORTS-1:0]                                   port_skip;
  logic        [ NUM_PORTS-1:0]                                   port_go_up;
  logic        [ NUM_PORTS-1:0]                                   port_restart;
  logic        [ NUM_PORTS-1:0]                                   port_clear_await;
  logic        [ NUM_PORTS-1:0]                                   port_go_down;
  logic        [ NUM_PORTS-1:0][DROP_RUN_W-1:0]                   port_drops;

  // Array head
  logic        [ NUM_PORTS-1:0]                                   arr_pop;
  logic        [ NUM_PORTS-1:0]                                   arr_insert;
  logic        [ NUM_PORTS-1:0]                                   arr_skip;
  logic        [ NUM_PORTS-1:0]                                   arr_go_live;
  logic        [ NUM_PORTS-1:0]                                   arr_clear_await;
  logic        [ NUM_PORTS-1:0][DROP_RUN_W-1:0]                   arr_drops;
  logic                                                           arr_active;
  logic                                                           arr_leave;
  logic                                                           arr_emit_valid;
  logic                                                           arr_emit_erased;
  logic        [     RAW_W-1:0]                                   arr_emit_i;
  logic        [     RAW_W-1:0]                                   arr_emit_q;
  logic                                                           arr_emit_mark;
  logic                                                           arr_emit_first;
  logic        [     TAG_W-1:0]                                   arr_emit_tag;
  logic        [ SMP_IDX_W-1:0]                                   arr_emit_index;
  logic                                                           arr_up;
  logic                                                           arr_unpaired;
  logic                                                           arr_port_down;
  logic                                                           arr_evt_down;
  logic                                                           arr_evt_pair_error;
  arr_ctrl_t                                                      arr_ctrl;
  arr_link_t                                                      arr_link;

  // Head decision for the port of this slot
  fe_entry_t                                                      head_entry;
  logic                                                           unused_tag;
  logic                                                           head_up;
  logic                                                           head_pop;
  logic                                                           head_emit;
  logic                                                           head_erased;
  logic                                                           head_realign;
  logic                                                           head_go_up;
  logic                                                           head_restart;
  logic                                                           head_clear_await;
  logic                                                           head_insert;
  logic                                                           head_skip;
  logic        [DROP_RUN_W-1:0]                                   head_drops;

  // Pipeline registers
  logic                                                           s1_valid_r;
  logic        [    PORT_W-1:0]                                   s1_port_r;
  logic                                                           s1_erased_r;
  logic        [     RAW_W-1:0]                                   s1_i_r;
  logic        [     RAW_W-1:0]                                   s1_q_r;
  logic                                                           s1_mark_r;
  logic                                                           s1_realign_r;
  logic                                                           s1_up_r;
  logic                                                           s1_array_r;
  logic        [ SMP_IDX_W-1:0]                                   s1_index_r;

  logic                                                           s2_valid_r;
  logic        [    PORT_W-1:0]                                   s2_port_r;
  logic                                                           s2_erased_r;
  logic signed [       Y_W-1:0]                                   s2_y_i_r;
  logic signed [       Y_W-1:0]                                   s2_y_q_r;
  logic                                                           s2_mark_r;
  logic                                                           s2_realign_r;
  logic                                                           s2_up_r;
  logic                                                           s2_array_r;
  logic        [ SMP_IDX_W-1:0]                                   s2_index_r;

  logic                                                           s3_valid_r;
  logic        [    PORT_W-1:0]                                   s3_port_r;
  logic                                                           s3_blanked_r;
  logic                                                           s3_erased_r;
  logic signed [       Y_W-1:0]                                   s3_y_i_r;
  logic signed [       Y_W-1:0]                                   s3_y_q_r;
  logic                                                           s3_mark_r;
  logic                                                           s3_realign_r;
  logic                                                           s3_up_r;
  logic                                                           s3_array_r;
  logic        [ SMP_IDX_W-1:0]                                   s3_index_r;

  // Combiner, and the up state of idle slots delayed to match it
  arr_smp_t                                                       arr_in;
  arr_smp_t                                                       arr_out;
  arr_smp_t                                                       tail_in;
  logic                                                           tail_array;
  logic        [ ARRAY_LAT-1:0]                                   idle_up_r;
  logic        [ ARRAY_LAT-1:0]                                   idle_array_r;

  // Datapath
  logic signed [       Y_W-1:0]                                   s1_y_i;
  logic signed [       Y_W-1:0]                                   s1_y_q;
  logic signed [       Y_W-1:0]                                   s2_step_i;
  logic signed [       Y_W-1:0]                                   s2_step_q;
  logic        [       Y_W-1:0]                                   s2_mag_i;
  logic        [       Y_W-1:0]                                   s2_mag_q;
  logic                                                           s2_blank;

  function automatic logic signed [Y_W-1:0] scaled_level(logic [RAW_W-1:0] code);
    logic signed [LEVEL_W:0] level;
    level = $signed({1'b0, code, 1'b0}) - LEVEL_OFFSET;
    return Y_W'($signed({level, {(LEVEL_SCALE_W - LEVEL_W - 1) {1'b0}}}));
  endfunction

  function automatic logic [Y_W-1:0] magnitude(logic signed [Y_W-1:0] value);
    return value[Y_W-1] ? Y_W'(-value) : Y_W'(value);
  endfunction

  // Per-port FIFO, write side and head state
  for (genvar p = 0; p < TDM_SLOTS; p++) begin : g_port
    if (p < NUM_PORTS) begin : g_present
      logic                 head_sel;
      logic [WRITE_LAT-1:0] come_up_r;

      assign head_sel            = i_slot == PORT_W'(p);
      assign cfg[p]              = i_port_cfg[p];

      // Head actions on this port
      assign port_pop[p]         = arr_active ? arr_pop[p] : head_sel && head_pop;
      assign port_insert[p]      = arr_active ? arr_insert[p] : head_sel && head_insert;
      assign port_skip[p]        = arr_active ? arr_skip[p] : head_sel && head_skip;
      assign port_go_up[p]       = arr_active ? arr_go_live[p] : head_sel && head_go_up;
      assign port_restart[p]     = !arr_active && head_sel && head_restart;
      assign port_clear_await[p] = arr_active ? arr_clear_await[p] : head_sel && head_clear_await;
      assign port_drops[p]       = arr_active ? arr_drops[p] : head_sel ? head_drops : '0;

      grd_ingest_port #(
          .FIFO_DEPTH_LOG2(FIFO_DEPTH_LOG2)
      ) u_port (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_smp_clk       (i_smp_clk[p]),
          .i_smp_rst_n     (i_smp_rst_n[p]),
          .i_smp_i         (i_smp_i[p]),
          .i_smp_q         (i_smp_q[p]),
          .i_time_mark     (i_time_mark),
          .i_dc_en         (i_port_cfg[p].dc_en),
          .i_hist_window   (i_port_cfg[p].hist_window),
          .o_fifo_valid    (fifo_valid[p]),
          .o_fifo_data     (fifo_data[p]),
          .o_fifo_peer_down(fifo_peer_down[p]),
          .i_pop           (port_pop[p]),
          .i_insert        (port_insert[p]),
          .i_skip          (port_skip[p]),
          .i_go_up         (port_go_up[p]),
          .i_restart       (port_restart[p]),
          .i_clear_await   (port_clear_await[p]),
          .i_drops         (port_drops[p]),
          .i_leave         (arr_leave),
          .i_arr_active    (arr_active),
          .i_arr_port_down (arr_port_down),
          .i_drift         (i_drift[p]),
          .o_up            (port_head_up[p]),
          .o_inserted      (port_inserted[p]),
          .o_lost          (port_lost[p]),
          .o_go_down       (port_go_down[p]),
          .o_await         (port_await[p]),
          .o_in_reset      (port_in_reset[p]),
          .i_hist_valid    (s1_valid_r && !s1_erased_r && s1_port_r == PORT_W'(p)),
          .i_code_i        (s1_i_r),
          .i_code_q        (s1_q_r),
          .i_dc_take       (s2_valid_r && !s2_erased_r && s2_port_r == PORT_W'(p)),
          .i_dc_step_i     (s2_step_i),
          .i_dc_step_q     (s2_step_q),
          .i_blanked       (s3_valid_r && s3_blanked_r && s3_port_r == PORT_W'(p)),
          .o_dc_i          (port_dc_i[p]),
          .o_dc_q          (port_dc_q[p]),
          .i_port_up       (i_port_up[p]),
          .i_notch_freq    (notch_freq_port[p]),
          .o_port_down     (o_port_down[p]),
          .o_evt_overflow  (o_evt_overflow[p]),
          .o_status        (o_status[p]),
          .o_hist          (o_hist[p])
      );

      for (genvar k = 0; k < NOTCHES; k++) begin : g_notch_freq
        assign notch_freq_port[p][k] = notch_freq[k][p];
      end

      // Re-aligned samples of this port on their way to the buffer
      // A port down reaches the buffer ahead of the samples still in the
      // pipeline, so each port down clears the marks of the re-aligned samples
      // it overtakes. Such a sample is still written at T but leaves the port
      // down. A restart's own sample enters after the clear.
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          come_up_r <= '0;
        end else begin
          come_up_r <= {
            come_up_r[WRITE_LAT-2:0] & ~{(WRITE_LAT - 1) {port_go_down[p]}},
            head_sel && head_emit && head_realign
          };
        end
      end

      assign come_up[p] = come_up_r[WRITE_LAT-1];
    end else begin : g_absent
      assign fifo_data[p]      = '0;
      assign fifo_valid[p]     = 1'b0;
      assign fifo_peer_down[p] = 1'b1;
      assign port_head_up[p]   = 1'b0;
      assign port_inserted[p]  = '0;
      assign port_lost[p]      = 1'b0;
      assign come_up[p]        = 1'b0;
      assign port_await[p]     = 1'b0;
      assign port_in_reset[p]  = 1'b0;
      assign cfg[p]            = '0;
      assign port_dc_i[p]      = '0;
      assign port_dc_q[p]      = '0;
    end
  end

  // Head: pop, insert an erased sample, or discard
  // The array-off head places samples by the port's own count, so it leaves
  // the tag alone.
  assign head_entry = fifo_data[i_slot];
  assign unused_tag = ^head_entry.tag;
  assign head_up    = port_head_up[i_slot];

  always_comb begin
    head_pop         = 1'b0;
    head_emit        = 1'b0;
    head_erased      = 1'b0;
    head_realign     = 1'b0;
    head_go_up       = 1'b0;
    head_restart     = 1'b0;
    head_clear_await = 1'b0;
    head_insert      = 1'b0;
    head_skip        = 1'b0;
    head_drops       = '0;
    if (fifo_valid[i_slot] && !port_lost[i_slot] && !arr_active) begin
      if (port_await[i_slot]) begin
        // Waiting for the restart mark: entries from before the reset are
        // dropped. No more than a FIFO's worth can be left, so the wait ends
        // after that many even if the reset never reached the write side.
        if (head_entry.drops == '1 || port_inserted[i_slot] == DROP_RUN_W'(FIFO_DEPTH)) begin
          if (!port_in_reset[i_slot]) begin
            head_pop         = 1'b1;
            head_emit        = 1'b1;
            head_realign     = 1'b1;
            head_go_up       = 1'b1;
            head_clear_await = 1'b1;
          end
        end else begin
          head_pop  = 1'b1;
          head_skip = 1'b1;
        end
      end else if (!head_up) begin
        // First sample after the port was down is placed at the time base.
        // Drops of the entry not yet filled in when the port went down are
        // counted here, since the port may go down in the middle of a run.
        head_pop     = 1'b1;
        head_emit    = 1'b1;
        head_realign = 1'b1;
        head_go_up   = 1'b1;
        if (head_entry.drops != '1) begin
          head_drops = head_entry.drops - port_inserted[i_slot];
        end
      end else if (head_entry.drops == '1) begin
        // A saturated drop run cannot be filled in, so the port restarts
        head_pop     = 1'b1;
        head_emit    = 1'b1;
        head_realign = 1'b1;
        head_restart = 1'b1;
        head_drops   = head_entry.drops;
      end else if (port_inserted[i_slot] != head_entry.drops) begin
        head_emit   = 1'b1;
        head_erased = 1'b1;
        head_insert = 1'b1;
        head_drops  = DROP_RUN_W'(1);
      end else begin
        head_pop  = 1'b1;
        head_emit = 1'b1;
      end
    end
  end

  // Array head
  grd_array_pair #(
      .NUM_PORTS    (NUM_PORTS),
      .FIFO_DEPTH   (FIFO_DEPTH),
      .DOWN_DELAY   (DOWN_DELAY),
      .ENABLE_GUARD (ENABLE_GUARD),
      .DISABLE_GUARD(DISABLE_GUARD)
  ) u_pair (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (i_slot),
      .i_en            (arr_ctrl.en),
      .i_ref_port      (i_ref_port),
      .i_time          (i_time),
      .i_fifo_valid    (fifo_valid[NUM_PORTS-1:0]),
      .i_fifo_data     (fifo_data[NUM_PORTS-1:0]),
      .i_live          (port_head_up[NUM_PORTS-1:0]),
      .i_lost          (port_lost[NUM_PORTS-1:0]),
      .i_await         (port_await[NUM_PORTS-1:0]),
      .i_in_reset      (port_in_reset[NUM_PORTS-1:0]),
      .i_inserted      (port_inserted[NUM_PORTS-1:0]),
      .o_pop           (arr_pop),
      .o_insert        (arr_insert),
      .o_skip          (arr_skip),
      .o_go_live       (arr_go_live),
      .o_clear_await   (arr_clear_await),
      .o_drops         (arr_drops),
      .o_active        (arr_active),
      .o_leave         (arr_leave),
      .o_emit_valid    (arr_emit_valid),
      .o_emit_erased   (arr_emit_erased),
      .o_emit_i        (arr_emit_i),
      .o_emit_q        (arr_emit_q),
      .o_emit_mark     (arr_emit_mark),
      .o_emit_first    (arr_emit_first),
      .o_emit_tag      (arr_emit_tag),
      .o_emit_index    (arr_emit_index),
      .o_up            (arr_up),
      .o_unpaired      (arr_unpaired),
      .o_port_down     (arr_port_down),
      .o_time_valid    (o_arr_time_valid),
      .o_time          (o_arr_time),
      .o_count_element (o_arr_count_element),
      .o_count_live    (o_arr_count_live),
      .o_evt_down      (arr_evt_down),
      .o_evt_pair_error(arr_evt_pair_error)
  );

  // Stage 1: head sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= arr_active ? arr_emit_valid : head_emit;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_port_r  <= i_slot;
    s1_index_r <= arr_emit_index;
    if (arr_active) begin
      s1_erased_r  <= arr_emit_erased;
      s1_i_r       <= arr_emit_i;
      s1_q_r       <= arr_emit_q;
      s1_mark_r    <= arr_emit_mark;
      s1_realign_r <= arr_emit_first;
    end else begin
      s1_erased_r  <= head_erased;
      s1_i_r       <= head_erased ? '0 : head_entry.i;
      s1_q_r       <= head_erased ? '0 : head_entry.q;
      s1_mark_r    <= !head_erased && head_entry.mark;
      s1_realign_r <= head_realign;
    end
  end

  // The slot's up state travels with it, so that the notches clear a port's
  // state only in slots behind its last sample. In array mode every port is
  // up while the array is.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_up_r    <= 1'b0;
      s2_up_r    <= 1'b0;
      s3_up_r    <= 1'b0;
      s1_array_r <= 1'b0;
      s2_array_r <= 1'b0;
      s3_array_r <= 1'b0;
    end else begin
      s1_up_r    <= arr_active ? arr_up : head_up;
      s2_up_r    <= s1_up_r;
      s3_up_r    <= s2_up_r;
      s1_array_r <= arr_active;
      s2_array_r <= s1_array_r;
      s3_array_r <= s2_array_r;
    end
  end

  // DC-offset removal
  assign s1_y_i = scaled_level(
      s1_i_r
  ) - $signed(
      {port_dc_i[s1_port_r][DC_W-1], port_dc_i[s1_port_r]}
  );
  assign s1_y_q = scaled_level(
      s1_q_r
  ) - $signed(
      {port_dc_q[s1_port_r][DC_W-1], port_dc_q[s1_port_r]}
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_port_r    <= s1_port_r;
    s2_erased_r  <= s1_erased_r;
    s2_y_i_r     <= s1_y_i;
    s2_y_q_r     <= s1_y_q;
    s2_mark_r    <= s1_mark_r;
    s2_realign_r <= s1_realign_r;
    s2_index_r   <= s1_index_r;
  end

  // DC update step and pulse blanking
  assign s2_step_i = s2_y_i_r >>> cfg[s2_port_r].dc_shift;
  assign s2_step_q = s2_y_q_r >>> cfg[s2_port_r].dc_shift;
  assign s2_mag_i = magnitude(s2_y_i_r);
  assign s2_mag_q = magnitude(s2_y_q_r);
  assign s2_blank  = s2_valid_r && !s2_erased_r && cfg[s2_port_r].blank_en
      && (s2_mag_i >= Y_W'(cfg[s2_port_r].blank_thr) || s2_mag_q >= Y_W'(cfg[s2_port_r].blank_thr));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_port_r    <= s2_port_r;
    s3_erased_r  <= s2_erased_r || s2_blank;
    s3_blanked_r <= s2_blank;
    s3_y_i_r     <= s2_y_i_r;
    s3_y_q_r     <= s2_y_q_r;
    s3_mark_r    <= s2_mark_r;
    s3_realign_r <= s2_realign_r;
    s3_index_r   <= s2_index_r;
  end

  // Combiner
  assign arr_in = '{
          valid: s3_valid_r && s3_array_r,
          port: s3_port_r,
          erased: s3_erased_r,
          y_i: s3_y_i_r,
          y_q: s3_y_q_r,
          mark: s3_mark_r,
          realign: s3_realign_r,
          up: s3_up_r,
          index: s3_index_r
      };

  assign arr_link = '{
          up: arr_up,
          unpaired: arr_unpaired,
          evt_down: arr_evt_down,
          evt_pair_error: arr_evt_pair_error
      };

  grd_array #(
      .NUM_PORTS(NUM_PORTS)
  ) u_array (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_smp         (arr_in),
      .o_smp         (arr_out),
      .i_array_up    (s3_array_r && s3_up_r),
      .i_link        (arr_link),
      .i_tic_next    (i_tic_next),
      .i_reg_req     (i_arr_reg_req),
      .o_reg_rsp     (o_arr_reg_rsp),
      .o_ctrl        (arr_ctrl),
      .o_commit      (o_arr_commit),
      .o_commit_index(o_arr_commit_index),
      .o_irq_down    (o_irq_array_down),
      .o_irq_limit   (o_irq_array_limit)
  );

  // Idle slots of array mode reach the notches as late as the beams do, so
  // that a port's notch state is cleared only behind its last beam sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_up_r    <= '0;
      idle_array_r <= '0;
    end else begin
      idle_up_r    <= {idle_up_r[ARRAY_LAT-2:0], s3_up_r};
      idle_array_r <= {idle_array_r[ARRAY_LAT-2:0], s3_array_r};
    end
  end

  // Notch input: an element sample, a beam, or an idle slot
  always_comb begin
    tail_array = 1'b0;
    if (s3_valid_r && !s3_array_r) begin
      tail_in = '{
          valid: 1'b1,
          port: s3_port_r,
          erased: s3_erased_r,
          y_i: s3_y_i_r,
          y_q: s3_y_q_r,
          mark: s3_mark_r,
          realign: s3_realign_r,
          up: s3_up_r,
          index: s3_index_r
      };
    end else if (arr_out.valid) begin
      tail_in    = arr_out;
      tail_array = 1'b1;
    end else begin
      tail_in       = arr_in;
      tail_in.valid = 1'b0;
      tail_in.up    = idle_array_r[ARRAY_LAT-1] ? idle_up_r[ARRAY_LAT-1] : s3_up_r;
    end
  end

  grd_ingest_tail #(
      .NUM_PORTS(NUM_PORTS)
  ) u_tail (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_smp       (tail_in),
      .i_array     (tail_array),
      .i_port_cfg  (i_port_cfg),
      .o_wr_valid  (o_wr_valid),
      .o_wr_port   (o_wr_port),
      .o_wr_smp    (o_wr_smp),
      .o_wr_mark   (o_wr_mark),
      .o_wr_realign(o_wr_realign),
      .o_wr_array  (o_wr_array),
      .o_wr_index  (o_wr_index),
      .o_notch_freq(notch_freq)
  );

  // A beam's first round brings its port up, because the array's down is
  // delayed to keep its order with the beams
  assign o_wr_up      = o_wr_realign && (o_wr_array || come_up[o_wr_port]);
  assign o_arr_active = arr_active;

  // Parameter checks
  if (ENABLE_GUARD <= OFF_TIME_LAT) begin : g_short_guard
    $error("grd_ingest: ENABLE_GUARD must exceed the array-off latency to T (%0d)", OFF_TIME_LAT);
  end
  if (DOWN_DELAY + 1 <= BEAM_LAST_LAT - TDM_SLOTS || DOWN_DELAY + 1 >= BEAM_FIRST_LAT + TDM_SLOTS)
  begin : g_down_order
    $error("grd_ingest: the array's port down must reach the buffer between %0d and %0d",
           BEAM_LAST_LAT - TDM_SLOTS, BEAM_FIRST_LAT + TDM_SLOTS);
  end
  if (DISABLE_GUARD <= DOWN_DELAY + 1) begin : g_short_disable
    $error("grd_ingest: DISABLE_GUARD must outlast the array's port down (%0d)", DOWN_DELAY + 1);
  end

  // Pipeline checks
  // verilog_format: off
  a_head_one_action: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({head_restart, head_go_up, head_insert, head_skip}))
    else $error("%m: head took two actions for one slot");
  a_pop_peer_up: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_pop |-> !fifo_peer_down[i_slot])
    else $error("%m: pop while the sample domain is in reset");
  a_one_port_per_stage: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> 32'(s1_port_r) < NUM_PORTS)
    else $error("%m: sample from an absent port");
  a_slot_order: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r && s2_valid_r |-> s1_port_r != s2_port_r)
    else $error("%m: one port in two adjacent stages");
  a_no_beam_collision: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(s3_valid_r && !s3_array_r && arr_out.valid))
    else $error("%m: element sample and beam met at the notch input");
  a_beams_up: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_up && !o_arr_time_valid |-> i_port_up != '0)
    else $error("%m: array up with its beams written but no port up");
  a_beam_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_out.valid |-> arr_out.port == s3_port_r)
    else $error("%m: beam left the combiner outside its port's slot");
  a_wr_up_realign: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_up |-> o_wr_valid && o_wr_realign)
    else $error("%m: sample that brings its port up is not re-aligned");
  a_round_frame: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_emit_valid && i_slot != '0 |-> s1_valid_r && s1_array_r && s1_index_r == arr_emit_index
        && $past(arr_emit_tag) == arr_emit_tag)
    else $error("%m: round split across frames, indexes or tags");
  // verilog_format: on

  // Up state of the buffer against the head, array mode off. The buffer takes
  // a port down one cycle after its head, and brings it up once the head has
  // been up for longer than the pipeline with no port down.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_up_check
    // verilog_format: off
    a_come_up_aligned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        come_up[p] |-> o_wr_valid && o_wr_realign && !o_wr_array && o_wr_port == PORT_W'(p))
      else $error("%m: come-up mark of port %0d missed its sample", p);
    a_buffer_down: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !arr_active && !port_head_up[p] |=> !i_port_up[p])
      else $error("%m: port %0d up in the buffer while its head holds it down", p);
    a_buffer_up: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!arr_active && port_head_up[p] && !port_go_down[p]) [* WRITE_LAT + 1] |-> i_port_up[p])
      else $error("%m: port %0d down in the buffer with its head up", p);
    // verilog_format: on
  end

endmodule
