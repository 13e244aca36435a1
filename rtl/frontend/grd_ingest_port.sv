// One port of the ingest: FIFO, head state, counters, DC estimate, histogram
//
// The port's samples cross into the core through its own FIFO. The head of
// the ingest (the port's own slot, or the array head in array mode) tells the
// port what it did with the entry at the FIFO's head, and the port keeps the
// state that goes with it: up, waiting for the restart after a reset, and the
// erased samples already put in for the entry's drops.
module grd_ingest_port
  import grd_pkg::*;
#(
    parameter int FIFO_DEPTH_LOG2 = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_smp_clk,
    input logic             i_smp_rst_n,
    input logic [RAW_W-1:0] i_smp_i,
    input logic [RAW_W-1:0] i_smp_q,
    input logic             i_time_mark,
    input logic             i_dc_en,
    input logic [     23:0] i_hist_window,

    // Head of the FIFO and what was done with it
    output logic                       o_fifo_valid,
    output fe_entry_t                  o_fifo_data,
    output logic                       o_fifo_peer_down,
    input  logic                       i_pop,
    input  logic                       i_insert,
    input  logic                       i_skip,
    input  logic                       i_go_up,
    input  logic                       i_restart,
    input  logic                       i_clear_await,
    input  logic      [DROP_RUN_W-1:0] i_drops,
    input  logic                       i_leave,
    input  logic                       i_arr_active,
    input  logic                       i_arr_port_down,
    input  logic                       i_drift,
    output logic                       o_up,
    output logic      [DROP_RUN_W-1:0] o_inserted,
    output logic                       o_lost,
    output logic                       o_go_down,
    output logic                       o_await,
    output logic                       o_in_reset,

    // Samples of this port in the pipeline
    input  logic                    i_hist_valid,
    input  logic        [RAW_W-1:0] i_code_i,
    input  logic        [RAW_W-1:0] i_code_q,
    input  logic                    i_dc_take,
    input  logic signed [   DC_W:0] i_dc_step_i,
    input  logic signed [   DC_W:0] i_dc_step_q,
    input  logic                    i_blanked,
    output logic        [ DC_W-1:0] o_dc_i,
    output logic        [ DC_W-1:0] o_dc_q,

    // Status and events
    input  logic                                           i_port_up,
    input  logic         [  NOTCHES-1:0][NOTCH_FREQ_W-1:0] i_notch_freq,
    output logic                                           o_port_down,
    output logic                                           o_evt_overflow,
    output port_status_t                                   o_status,
    output logic         [HIST_BINS-1:0][  HIST_CNT_W-1:0] o_hist
);

  localparam int ENTRY_W = $bits(fe_entry_t);
  localparam int WATCHDOG_W = $clog2(PORT_WATCHDOG_CYCLES) + 1;
  localparam int Y_W = DC_W + 1;

  fe_entry_t                  wr_entry;
  logic                       wr_ready;
  logic                       wr_peer_down;
  logic                       wr_valid;
  logic                       fifo_rst_n;
  logic                       in_reset;
  logic                       await_r;
  logic      [WATCHDOG_W-1:0] watchdog_r;
  logic                       watchdog_expired;
  logic                       lost;
  logic                       go_down;
  logic                       drift_down;
  logic                       head_up_r;
  logic      [DROP_RUN_W-1:0] inserted_r;

  grd_ingest_wr u_wr (
      .i_smp_clk   (i_smp_clk),
      .i_smp_rst_n (i_smp_rst_n),
      .i_smp_i     (i_smp_i),
      .i_smp_q     (i_smp_q),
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
      .i_wr_clk      (i_smp_clk),
      .i_wr_rst_n    (fifo_rst_n),
      .i_wr_valid    (wr_valid),
      .o_wr_ready    (wr_ready),
      .i_wr_data     (wr_entry),
      .o_wr_peer_down(wr_peer_down),
      .i_rd_clk      (i_clk),
      .i_rd_rst_n    (i_rst_n),
      .o_rd_valid    (o_fifo_valid),
      .i_rd_ready    (i_pop),
      .o_rd_data     (o_fifo_data),
      .o_rd_peer_down(o_fifo_peer_down)
  );

  // Sample-domain reset, seen as a level in the core
  grd_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (!i_smp_rst_n),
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
      end else if (i_clear_await) begin
        await_r <= 1'b0;
      end
    end
  end

  // Up state and erased-sample insertion
  // A reset or a stopped clock takes the port down in any cycle, not only in
  // its slot. A restart mark on a port that is up takes it down and brings it
  // straight back at the time base. In array mode the up state tells that the
  // element is live, and the array head takes the ports down.
  // A drift takes the port down and leaves the count of erased samples put
  // in for the head entry, so that the sample that brings the port back up
  // counts the rest of its drops. A restart in the same cycle realigns anyway.
  assign lost       = head_up_r && (in_reset || o_fifo_peer_down || watchdog_expired);
  assign drift_down = !i_arr_active && head_up_r && i_drift;
  assign go_down    = i_arr_active ? i_arr_port_down : lost || i_restart || drift_down;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || lost || in_reset || i_leave) begin
      head_up_r  <= 1'b0;
      inserted_r <= '0;
    end else if (i_go_up || i_restart) begin
      head_up_r  <= 1'b1;
      inserted_r <= '0;
    end else begin
      if (drift_down) begin
        head_up_r <= 1'b0;
      end
      if (i_insert || i_skip) begin
        inserted_r <= inserted_r + DROP_RUN_W'(1);
      end else if (i_pop) begin
        inserted_r <= '0;
      end
    end
  end

  // Stopped-clock watchdog
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !head_up_r || o_fifo_valid) begin
      watchdog_r <= '0;
    end else if (watchdog_r != WATCHDOG_W'(PORT_WATCHDOG_CYCLES)) begin
      watchdog_r <= watchdog_r + WATCHDOG_W'(1);
    end
  end

  assign watchdog_expired = watchdog_r == WATCHDOG_W'(PORT_WATCHDOG_CYCLES);
  assign o_up             = head_up_r;
  assign o_inserted       = inserted_r;
  assign o_lost           = lost;
  assign o_go_down        = go_down;
  assign o_await          = await_r;
  assign o_in_reset       = in_reset;

  // Status counters and events
  logic [          31:0] drop_count_r;
  logic [DROP_RUN_W-1:0] drop_add_r;
  logic [          31:0] blank_count_r;
  logic [          15:0] down_count_r;
  logic                  port_down_r;
  logic                  drift_r;
  logic                  overflow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r  <= '0;
      drop_add_r    <= '0;
      blank_count_r <= '0;
      down_count_r  <= '0;
      port_down_r   <= 1'b0;
      drift_r       <= 1'b0;
      overflow_r    <= 1'b0;
    end else begin
      port_down_r  <= go_down;
      drift_r      <= drift_down;
      overflow_r   <= i_drops != '0;
      drop_add_r   <= i_drops;
      drop_count_r <= drop_count_r + 32'(drop_add_r);
      if (go_down) begin
        down_count_r <= down_count_r + 16'd1;
      end
      if (i_blanked) begin
        blank_count_r <= blank_count_r + 32'd1;
      end
    end
  end

  // DC estimate
  logic        [DC_W-1:0] dc_i_r;
  logic        [DC_W-1:0] dc_q_r;
  logic signed [ Y_W-1:0] dc_sum_i;
  logic signed [ Y_W-1:0] dc_sum_q;

  assign dc_sum_i = $signed({dc_i_r[DC_W-1], dc_i_r}) + i_dc_step_i;
  assign dc_sum_q = $signed({dc_q_r[DC_W-1], dc_q_r}) + i_dc_step_q;

  // The estimate stays between the old value and 1024 x, so 16 bits never wrap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dc_en) begin
      dc_i_r <= '0;
      dc_q_r <= '0;
    end else if (i_dc_take) begin
      dc_i_r <= dc_sum_i[DC_W-1:0];
      dc_q_r <= dc_sum_q[DC_W-1:0];
    end
  end

  // Histogram of the input codes
  logic [31:0] hist_seq;

  grd_hist u_hist (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_hist_valid),
      .i_code_i(i_code_i),
      .i_code_q(i_code_q),
      .i_window(i_hist_window),
      .o_bins  (o_hist),
      .o_seq   (hist_seq)
  );

  assign o_dc_i                 = dc_i_r;
  assign o_dc_q                 = dc_q_r;
  assign o_port_down            = port_down_r;
  assign o_evt_overflow         = overflow_r;
  assign o_status.up            = i_port_up;
  assign o_status.overflow      = overflow_r;
  assign o_status.drop_count    = drop_count_r;
  assign o_status.blank_count   = blank_count_r;
  assign o_status.dc_i          = dc_i_r;
  assign o_status.dc_q          = dc_q_r;
  assign o_status.hist_seq      = hist_seq;
  assign o_status.down_count    = down_count_r;
  assign o_status.notch_freq    = i_notch_freq;
  assign o_status.drift         = drift_r;

  // Handshake checks
  // verilog_format: off
  a_dc_no_wrap: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dc_take && i_dc_en |-> dc_sum_i[Y_W-1] == dc_sum_i[DC_W-1] && dc_sum_q[Y_W-1] == dc_sum_q[DC_W-1])
    else $error("%m: DC estimate left its 16-bit range");
  a_pop_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop |-> o_fifo_valid)
    else $error("%m: pop from an empty FIFO");
  a_insert_bounded: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fifo_valid && (head_up_r || inserted_r != '0) && !o_await |-> inserted_r <= o_fifo_data.drops)
    else $error("%m: more erased samples than drops");
  a_drift_is_down: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drift_r |-> port_down_r)
    else $error("%m: drift reported without the port going down");
  a_drift_single: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drift_down |=> !drift_down)
    else $error("%m: one drift taken twice");
  // verilog_format: on

endmodule
