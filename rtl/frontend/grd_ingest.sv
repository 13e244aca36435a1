// Front-end ingest: per-port asynchronous FIFOs and the shared sample pipeline
//
// Each port's samples cross into the core through its own FIFO. One pipeline
// visits the ports in a fixed four-slot round robin and takes at most one
// sample per clock: the head pops the FIFO (or puts in an erased sample for
// each drop the write side reported), then come DC-offset removal, pulse
// blanking, the two notch filters and requantization, and the result goes to
// the sample buffer. The head also decides when a port goes down and comes
// back up.
module grd_ingest
  import grd_pkg::*;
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
    output logic                                                        o_wr_valid,
    output logic         [   PORT_W-1:0]                                o_wr_port,
    output smp_t                                                        o_wr_smp,
    output logic                                                        o_wr_mark,
    output logic                                                        o_wr_realign,
    output logic         [NUM_PORTS-1:0]                                o_port_down,
    output logic         [NUM_PORTS-1:0]                                o_evt_overflow,
    output port_status_t [NUM_PORTS-1:0]                                o_status,
    output logic         [NUM_PORTS-1:0][HIST_BINS-1:0][HIST_CNT_W-1:0] o_hist
);

  localparam int FIFO_DEPTH_LOG2 = 4;
  localparam int FIFO_DEPTH = 1 << FIFO_DEPTH_LOG2;
  localparam int ENTRY_W = $bits(fe_entry_t);
  localparam int WATCHDOG_W = $clog2(PORT_WATCHDOG_CYCLES) + 1;
  localparam int Y_W = DC_W + 1;
  localparam int LEVEL_SCALE_W = DC_W;
  localparam int BIASED_W = Y_W + 1;
  localparam int QUANT_SHIFT = 11;
  localparam logic signed [BIASED_W-1:0] QUANT_BIAS = BIASED_W'(16384);
  localparam logic signed [LEVEL_W:0] LEVEL_OFFSET = (LEVEL_W + 1)'(15);
  localparam int NOTCH_LAT = 3;
  localparam int SIDE_DEPTH = NOTCHES * NOTCH_LAT;

  // Ports padded to the four slots, absent ports read as idle
  fe_entry_t   [ TDM_SLOTS-1:0]                                     fifo_data;
  logic        [ TDM_SLOTS-1:0]                                     fifo_valid;
  logic        [ TDM_SLOTS-1:0]                                     fifo_peer_down;
  logic        [ TDM_SLOTS-1:0]                                     port_head_up;
  logic        [ TDM_SLOTS-1:0][DROP_RUN_W-1:0]                     port_inserted;
  logic        [ TDM_SLOTS-1:0]                                     port_lost;
  logic        [ TDM_SLOTS-1:0]                                     port_await;
  logic        [ TDM_SLOTS-1:0]                                     port_in_reset;
  port_cfg_t   [ TDM_SLOTS-1:0]                                     cfg;
  logic        [ TDM_SLOTS-1:0][      DC_W-1:0]                     port_dc_i;
  logic        [ TDM_SLOTS-1:0][      DC_W-1:0]                     port_dc_q;

  // Notch settings and live frequencies, per notch and port
  logic        [   NOTCHES-1:0][ NUM_PORTS-1:0]                     notch_en;
  logic        [   NOTCHES-1:0][ NUM_PORTS-1:0][NOTCH_RADIUS_W-1:0] notch_radius;
  logic        [   NOTCHES-1:0][ NUM_PORTS-1:0][  NOTCH_STEP_W-1:0] notch_step;
  logic        [   NOTCHES-1:0][ NUM_PORTS-1:0][  NOTCH_FREQ_W-1:0] notch_start;
  logic        [   NOTCHES-1:0][ NUM_PORTS-1:0][  NOTCH_FREQ_W-1:0] notch_freq;

  // Head decision for the port of this slot
  fe_entry_t                                                        head_entry;
  logic                                                             head_up;
  logic                                                             head_pop;
  logic                                                             head_emit;
  logic                                                             head_erased;
  logic                                                             head_realign;
  logic                                                             head_go_up;
  logic                                                             head_restart;
  logic                                                             head_clear_await;
  logic                                                             head_insert;
  logic                                                             head_skip;
  logic        [DROP_RUN_W-1:0]                                     head_drops;

  // Pipeline registers
  logic                                                             s1_valid_r;
  logic        [    PORT_W-1:0]                                     s1_port_r;
  logic                                                             s1_erased_r;
  logic        [     RAW_W-1:0]                                     s1_i_r;
  logic        [     RAW_W-1:0]                                     s1_q_r;
  logic                                                             s1_mark_r;
  logic                                                             s1_realign_r;
  logic                                                             s1_up_r;

  logic                                                             s2_valid_r;
  logic        [    PORT_W-1:0]                                     s2_port_r;
  logic                                                             s2_erased_r;
  logic signed [       Y_W-1:0]                                     s2_y_i_r;
  logic signed [       Y_W-1:0]                                     s2_y_q_r;
  logic                                                             s2_mark_r;
  logic                                                             s2_realign_r;
  logic                                                             s2_up_r;

  logic                                                             s3_valid_r;
  logic        [    PORT_W-1:0]                                     s3_port_r;
  logic                                                             s3_blanked_r;
  logic                                                             s3_erased_r;
  logic signed [       Y_W-1:0]                                     s3_y_i_r;
  logic signed [       Y_W-1:0]                                     s3_y_q_r;
  logic                                                             s3_mark_r;
  logic                                                             s3_realign_r;
  logic                                                             s3_up_r;

  // Notch chain and the sample's other fields beside it
  logic signed [     NOTCHES:0][       Y_W-1:0]                     notch_y_i;
  logic signed [     NOTCHES:0][       Y_W-1:0]                     notch_y_q;
  logic        [  SIDE_DEPTH:0]                                     side_valid;
  logic        [  SIDE_DEPTH:0][    PORT_W-1:0]                     side_port;
  logic        [  SIDE_DEPTH:0]                                     side_erased;
  logic        [  SIDE_DEPTH:0]                                     side_mark;
  logic        [  SIDE_DEPTH:0]                                     side_realign;
  logic        [  SIDE_DEPTH:0]                                     side_up;

  logic                                                             s4_valid_r;
  logic        [    PORT_W-1:0]                                     s4_port_r;
  smp_t                                                             s4_smp_r;
  logic                                                             s4_mark_r;
  logic                                                             s4_realign_r;

  // Datapath
  logic signed [       Y_W-1:0]                                     s1_y_i;
  logic signed [       Y_W-1:0]                                     s1_y_q;
  logic signed [       Y_W-1:0]                                     s2_step_i;
  logic signed [       Y_W-1:0]                                     s2_step_q;
  logic        [       Y_W-1:0]                                     s2_mag_i;
  logic        [       Y_W-1:0]                                     s2_mag_q;
  logic                                                             s2_blank;
  logic        [     RAW_W-1:0]                                     quant_code_i;
  logic        [     RAW_W-1:0]                                     quant_code_q;

  function automatic logic signed [Y_W-1:0] scaled_level(logic [RAW_W-1:0] code);
    logic signed [LEVEL_W:0] level;
    level = $signed({1'b0, code, 1'b0}) - LEVEL_OFFSET;
    return Y_W'($signed({level, {(LEVEL_SCALE_W - LEVEL_W - 1) {1'b0}}}));
  endfunction

  function automatic logic [Y_W-1:0] magnitude(logic signed [Y_W-1:0] value);
    return value[Y_W-1] ? Y_W'(-value) : Y_W'(value);
  endfunction

  function automatic logic [RAW_W-1:0] requantize(logic signed [Y_W-1:0] value);
    logic signed [BIASED_W-1:0] biased;
    biased = BIASED_W'(value) + QUANT_BIAS;
    if (biased[BIASED_W-1]) begin
      return '0;
    end else if (|biased[BIASED_W-2:QUANT_SHIFT+RAW_W]) begin
      return '1;
    end else begin
      return biased[QUANT_SHIFT+:RAW_W];
    end
  endfunction

  // Per-port FIFO, write side and head state
  for (genvar p = 0; p < TDM_SLOTS; p++) begin : g_port
    if (p < NUM_PORTS) begin : g_present
      fe_entry_t                  wr_entry;
      logic                       wr_ready;
      logic                       wr_peer_down;
      logic                       wr_valid;
      logic                       fifo_rst_n;
      logic                       in_reset;
      logic                       await_r;
      logic                       head_sel;
      logic      [WATCHDOG_W-1:0] watchdog_r;
      logic                       watchdog_expired;
      logic                       go_down;
      logic                       head_up_r;
      logic      [DROP_RUN_W-1:0] inserted_r;

      grd_ingest_wr u_wr (
          .i_smp_clk   (i_smp_clk[p]),
          .i_smp_rst_n (i_smp_rst_n[p]),
          .i_smp_i     (i_smp_i[p]),
          .i_smp_q     (i_smp_q[p]),
          .i_time_mark (i_time_mark),
          .i_core_rst_n(i_rst_n),
          .o_fifo_rst_n(fifo_rst_n),
          .i_ready     (wr_ready),
          .i_peer_down (wr_peer_down),
          .o_valid     (wr_valid),
          .o_entry     (wr_entry)
      );

      grd_async_fifo #(
          .WIDTH     (ENTRY_W),
          .DEPTH_LOG2(FIFO_DEPTH_LOG2)
      ) u_fifo (
          .i_wr_clk      (i_smp_clk[p]),
          .i_wr_rst_n    (fifo_rst_n),
          .i_wr_valid    (wr_valid),
          .o_wr_ready    (wr_ready),
          .i_wr_data     (wr_entry),
          .o_wr_peer_down(wr_peer_down),
          .i_rd_clk      (i_clk),
          .i_rd_rst_n    (i_rst_n),
          .o_rd_valid    (fifo_valid[p]),
          .i_rd_ready    (head_sel && head_pop),
          .o_rd_data     (fifo_data[p]),
          .o_rd_peer_down(fifo_peer_down[p])
      );

      assign head_sel = i_slot == PORT_W'(p);
      assign cfg[p]   = i_port_cfg[p];

      // Sample-domain reset, seen as a level in the core
      grd_sync #(
          .WIDTH (1),
          .STAGES(2)
      ) u_reset_sync (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    (!i_smp_rst_n[p]),
          .o_q    (in_reset)
      );

      // After a reset of the sample domain, entries left from before it are
      // dropped until the restart mark arrives with the first new sample.
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          await_r <= 1'b0;
        end else begin
          if (in_reset) begin
            await_r <= 1'b1;
          end else if (head_sel && head_clear_await) begin
            await_r <= 1'b0;
          end
        end
      end

      // Up state and erased-sample insertion
      // A reset or a stopped clock takes the port down in any cycle, not only in
      // its slot. A restart mark on a port that is up takes it down and brings
      // it straight back at the time base.
      assign port_lost[p]     = head_up_r && (in_reset || fifo_peer_down[p] || watchdog_expired);
      assign port_await[p]    = await_r;
      assign port_in_reset[p] = in_reset;
      assign go_down          = port_lost[p] || (head_sel && head_restart);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || port_lost[p] || in_reset) begin
          head_up_r  <= 1'b0;
          inserted_r <= '0;
        end else if (head_sel) begin
          if (head_go_up || head_restart) begin
            head_up_r  <= 1'b1;
            inserted_r <= '0;
          end else if (head_insert || head_skip) begin
            inserted_r <= inserted_r + DROP_RUN_W'(1);
          end else if (head_pop) begin
            inserted_r <= '0;
          end
        end
      end

      // Stopped-clock watchdog
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !head_up_r || fifo_valid[p]) begin
          watchdog_r <= '0;
        end else if (watchdog_r != WATCHDOG_W'(PORT_WATCHDOG_CYCLES)) begin
          watchdog_r <= watchdog_r + WATCHDOG_W'(1);
        end
      end

      assign watchdog_expired = watchdog_r == WATCHDOG_W'(PORT_WATCHDOG_CYCLES);
      assign port_head_up[p]  = head_up_r;
      assign port_inserted[p] = inserted_r;

      // Status counters and events
      logic [          31:0] drop_count_r;
      logic [DROP_RUN_W-1:0] drop_add_r;
      logic [          31:0] blank_count_r;
      logic [          15:0] down_count_r;
      logic                  port_down_r;
      logic                  overflow_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          drop_count_r  <= '0;
          drop_add_r    <= '0;
          blank_count_r <= '0;
          down_count_r  <= '0;
          port_down_r   <= 1'b0;
          overflow_r    <= 1'b0;
        end else begin
          port_down_r  <= go_down;
          overflow_r   <= head_sel && head_drops != '0;
          drop_add_r   <= head_sel ? head_drops : '0;
          drop_count_r <= drop_count_r + 32'(drop_add_r);
          if (go_down) begin
            down_count_r <= down_count_r + 16'd1;
          end
          if (s3_valid_r && s3_blanked_r && s3_port_r == PORT_W'(p)) begin
            blank_count_r <= blank_count_r + 32'd1;
          end
        end
      end

      // DC estimate
      logic        [DC_W-1:0] dc_i_r;
      logic        [DC_W-1:0] dc_q_r;
      logic signed [ Y_W-1:0] dc_sum_i;
      logic signed [ Y_W-1:0] dc_sum_q;
      logic                   dc_take;

      assign dc_take  = s2_valid_r && !s2_erased_r && s2_port_r == PORT_W'(p);
      assign dc_sum_i = $signed({dc_i_r[DC_W-1], dc_i_r}) + s2_step_i;
      assign dc_sum_q = $signed({dc_q_r[DC_W-1], dc_q_r}) + s2_step_q;

      // The estimate stays between the old value and 1024 x, so 16 bits never wrap
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !cfg[p].dc_en) begin
          dc_i_r <= '0;
          dc_q_r <= '0;
        end else if (dc_take) begin
          dc_i_r <= dc_sum_i[DC_W-1:0];
          dc_q_r <= dc_sum_q[DC_W-1:0];
        end
      end

      // verilog_format: off
      a_dc_no_wrap: assert property (@(posedge i_clk) disable iff (!i_rst_n)
          dc_take && cfg[p].dc_en |-> dc_sum_i[Y_W-1] == dc_sum_i[DC_W-1] && dc_sum_q[Y_W-1] == dc_sum_q[DC_W-1])
        else $error("%m: DC estimate left its 16-bit range");
      // verilog_format: on

      // Histogram of the input codes
      logic [31:0] hist_seq;

      grd_hist u_hist (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_valid (s1_valid_r && !s1_erased_r && s1_port_r == PORT_W'(p)),
          .i_code_i(s1_i_r),
          .i_code_q(s1_q_r),
          .i_window(cfg[p].hist_window),
          .o_bins  (o_hist[p]),
          .o_seq   (hist_seq)
      );

      assign port_dc_i[p]            = dc_i_r;
      assign port_dc_q[p]            = dc_q_r;
      assign o_port_down[p]          = port_down_r;
      assign o_evt_overflow[p]       = overflow_r;
      assign o_status[p].up          = i_port_up[p];
      assign o_status[p].overflow    = overflow_r;
      assign o_status[p].drop_count  = drop_count_r;
      assign o_status[p].blank_count = blank_count_r;
      assign o_status[p].dc_i        = dc_i_r;
      assign o_status[p].dc_q        = dc_q_r;
      assign o_status[p].hist_seq    = hist_seq;
      assign o_status[p].down_count  = down_count_r;

      for (genvar k = 0; k < NOTCHES; k++) begin : g_notch_cfg
        assign notch_en[k][p]            = cfg[p].notch_en[k];
        assign notch_radius[k][p]        = cfg[p].notch_radius[k];
        assign notch_step[k][p]          = cfg[p].notch_step[k];
        assign notch_start[k][p]         = cfg[p].notch_start[k];
        assign o_status[p].notch_freq[k] = notch_freq[k][p];
      end

      // Handshake checks
      // verilog_format: off
      a_pop_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
          head_sel && head_pop |-> fifo_valid[p])
        else $error("%m: pop from an empty FIFO");
      a_insert_bounded: assert property (@(posedge i_clk) disable iff (!i_rst_n)
          head_up_r && fifo_valid[p] |-> inserted_r <= fifo_data[p].drops)
        else $error("%m: more erased samples than drops");
      // verilog_format: on
    end else begin : g_absent
      assign fifo_data[p]      = '0;
      assign fifo_valid[p]     = 1'b0;
      assign fifo_peer_down[p] = 1'b1;
      assign port_head_up[p]   = 1'b0;
      assign port_inserted[p]  = '0;
      assign port_lost[p]      = 1'b0;
      assign port_await[p]     = 1'b0;
      assign port_in_reset[p]  = 1'b0;
      assign cfg[p]            = '0;
      assign port_dc_i[p]      = '0;
      assign port_dc_q[p]      = '0;
    end
  end

  // Head: pop, insert an erased sample, or discard
  assign head_entry = fifo_data[i_slot];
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
    if (fifo_valid[i_slot] && !port_lost[i_slot]) begin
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
        // First sample after the port was down is placed at the time base
        head_pop     = 1'b1;
        head_emit    = 1'b1;
        head_realign = 1'b1;
        head_go_up   = 1'b1;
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

  // Stage 1: head sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= head_emit;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_port_r    <= i_slot;
    s1_erased_r  <= head_erased;
    s1_i_r       <= head_erased ? '0 : head_entry.i;
    s1_q_r       <= head_erased ? '0 : head_entry.q;
    s1_mark_r    <= !head_erased && head_entry.mark;
    s1_realign_r <= head_realign;
  end

  // The slot's up state travels with it, so that the notches clear a port's
  // state only in slots behind its last sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_up_r <= 1'b0;
      s2_up_r <= 1'b0;
      s3_up_r <= 1'b0;
    end else begin
      s1_up_r <= head_up;
      s2_up_r <= s1_up_r;
      s3_up_r <= s2_up_r;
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
  end

  // Notch filters
  assign notch_y_i[0]    = s3_y_i_r;
  assign notch_y_q[0]    = s3_y_q_r;
  assign side_valid[0]   = s3_valid_r;
  assign side_port[0]    = s3_port_r;
  assign side_erased[0]  = s3_erased_r;
  assign side_mark[0]    = s3_mark_r;
  assign side_realign[0] = s3_realign_r;
  assign side_up[0]      = s3_up_r;

  for (genvar k = 0; k < NOTCHES; k++) begin : g_notch
    grd_notch #(
        .NUM_PORTS(NUM_PORTS),
        .X_W      (Y_W)
    ) u_notch (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (side_valid[k*NOTCH_LAT]),
        .i_port   (side_port[k*NOTCH_LAT]),
        .i_erased (side_erased[k*NOTCH_LAT]),
        .i_realign(side_realign[k*NOTCH_LAT]),
        .i_up     (side_up[k*NOTCH_LAT]),
        .i_x_i    (notch_y_i[k]),
        .i_x_q    (notch_y_q[k]),
        .i_en     (notch_en[k]),
        .i_radius (notch_radius[k]),
        .i_step   (notch_step[k]),
        .i_start  (notch_start[k]),
        .o_e_i    (notch_y_i[k+1]),
        .o_e_q    (notch_y_q[k+1]),
        .o_freq   (notch_freq[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid[SIDE_DEPTH:1] <= '0;
      side_up[SIDE_DEPTH:1]    <= '0;
    end else begin
      side_valid[SIDE_DEPTH:1] <= side_valid[SIDE_DEPTH-1:0];
      side_up[SIDE_DEPTH:1]    <= side_up[SIDE_DEPTH-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    side_port[SIDE_DEPTH:1]    <= side_port[SIDE_DEPTH-1:0];
    side_erased[SIDE_DEPTH:1]  <= side_erased[SIDE_DEPTH-1:0];
    side_mark[SIDE_DEPTH:1]    <= side_mark[SIDE_DEPTH-1:0];
    side_realign[SIDE_DEPTH:1] <= side_realign[SIDE_DEPTH-1:0];
  end

  // Requantization to the buffer format
  assign quant_code_i = side_erased[SIDE_DEPTH] ? '0 : requantize(notch_y_i[NOTCHES]);
  assign quant_code_q = side_erased[SIDE_DEPTH] ? '0 : requantize(notch_y_q[NOTCHES]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= side_valid[SIDE_DEPTH];
    end
  end

  always_ff @(posedge i_clk) begin
    s4_port_r       <= side_port[SIDE_DEPTH];
    s4_smp_r.erased <= side_erased[SIDE_DEPTH];
    s4_smp_r.i      <= quant_code_i;
    s4_smp_r.q      <= quant_code_q;
    s4_mark_r       <= side_mark[SIDE_DEPTH];
    s4_realign_r    <= side_realign[SIDE_DEPTH];
  end

  assign o_wr_valid   = s4_valid_r;
  assign o_wr_port    = s4_port_r;
  assign o_wr_smp     = s4_smp_r;
  assign o_wr_mark    = s4_mark_r;
  assign o_wr_realign = s4_realign_r;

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
  a_erased_clean: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && o_wr_smp.erased |-> o_wr_smp.i == '0 && o_wr_smp.q == '0)
    else $error("%m: erased sample with non-zero codes");
  // verilog_format: on

endmodule
