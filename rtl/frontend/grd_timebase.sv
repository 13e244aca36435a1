// Time base: sample count of the reference port, tic, PPS and time mark
//
// The time base copies the write index of the host's reference port, or of the
// lowest-numbered port that is up while the reference is down, and holds while
// no port is up. While the array is down it copies the ingest's count of the
// counting element's samples instead. Tic and PPS compare it against their
// next indexes in two 32-bit halves over two cycles. The PPS advance is split
// the same way, and the tic advance takes its upper half from a register, so
// that TIC_NEXT changes in one step.
module grd_timebase
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  tb_cfg_t                                   i_cfg,
    input  logic       [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input  logic       [NUM_PORTS-1:0]                i_port_up,
    input  logic                                      i_mark_valid,
    input  logic       [   PORT_W-1:0]                i_mark_port,
    input  logic       [SMP_IDX_W-1:0]                i_mark_index,
    input  logic                                      i_arr_valid,
    input  logic       [SMP_IDX_W-1:0]                i_arr_time,
    input  logic       [   PORT_W-1:0]                i_arr_element,
    input  logic                                      i_arr_live,
    output logic       [SMP_IDX_W-1:0]                o_time,
    output logic       [SMP_IDX_W-1:0]                o_time_next,
    output tb_status_t                                o_status,
    output logic                                      o_pps,
    output logic                                      o_tic,
    output logic       [SMP_IDX_W-1:0]                o_tic_index,
    output logic                                      o_evt_mark
);

  localparam int HALF_W = SMP_IDX_W / 2;
  localparam int PPS_WIDTH_W = $bits(i_cfg.pps_width);
  localparam int HOLD_W = 3;

  // Cycles to wait after a next index changes: two for the split add or the
  // upper half's increment, one more for the PPS end sum and one for the
  // compare register.
  localparam logic [HOLD_W-1:0] TIC_HOLD = HOLD_W'(3);
  localparam logic [HOLD_W-1:0] PPS_HOLD = HOLD_W'(6);

  logic [TDM_SLOTS-1:0][SMP_IDX_W-1:0] index_pad;
  logic [TDM_SLOTS-1:0]                up_pad;
  logic                                ref_up;
  logic [   PORT_W-1:0]                lowest_up;
  logic [   PORT_W-1:0]                active;
  logic                                live;
  logic [SMP_IDX_W-1:0]                active_index;

  logic [SMP_IDX_W-1:0]                time_r;
  logic [SMP_IDX_W-1:0]                time_next_r;
  logic [   PORT_W-1:0]                active_r;
  logic                                live_r;
  logic                                arr_valid_r;
  logic                                arr_live_r;
  logic [SMP_IDX_W-1:0]                arr_time_r;
  logic [SMP_IDX_W-1:0]                source_index;

  // Compare results of time_r against a 64-bit value, registered per half
  typedef struct packed {
    logic high_gt;
    logic high_eq;
    logic low_ge;
  } half_cmp_t;

  function automatic half_cmp_t compare(logic [SMP_IDX_W-1:0] value, logic [SMP_IDX_W-1:0] limit);
    half_cmp_t result;
    result.high_gt = value[HALF_W+:HALF_W] > limit[HALF_W+:HALF_W];
    result.high_eq = value[HALF_W+:HALF_W] == limit[HALF_W+:HALF_W];
    result.low_ge  = value[HALF_W-1:0] >= limit[HALF_W-1:0];
    return result;
  endfunction

  function automatic logic reached(half_cmp_t cmp);
    return cmp.high_gt || (cmp.high_eq && cmp.low_ge);
  endfunction

  // Tic state
  logic      [  SMP_IDX_W-1:0] tic_next_r;
  logic      [     HALF_W-1:0] tic_high_next_r;
  logic      [     HOLD_W-1:0] tic_hold_r;
  half_cmp_t                   tic_cmp_r;
  logic                        tic_fire;
  logic      [       HALF_W:0] tic_low_sum;
  logic                        tic_r;
  logic      [  SMP_IDX_W-1:0] tic_index_r;
  logic      [           31:0] tic_count_r;

  // PPS state
  logic      [  SMP_IDX_W-1:0] pps_next_r;
  logic                        pps_carry_r;
  logic      [     HOLD_W-1:0] pps_hold_r;
  logic      [PPS_WIDTH_W-1:0] pps_width_r;
  logic      [       HALF_W:0] pps_low_sum;
  logic      [       HALF_W:0] end_low_sum;
  logic      [     HALF_W-1:0] end_low_r;
  logic                        end_carry_r;
  logic      [     HALF_W-1:0] end_high_base_r;
  logic      [  SMP_IDX_W-1:0] pps_end_r;
  half_cmp_t                   pps_start_cmp_r;
  half_cmp_t                   pps_end_cmp_r;
  logic                        pps_advance;
  logic                        pps_r;

  // Time mark
  logic      [  SMP_IDX_W-1:0] mark_index_r;
  logic      [           31:0] mark_count_r;
  logic                        mark_evt_r;

  // Active reference
  for (genvar p = 0; p < TDM_SLOTS; p++) begin : g_pad
    if (p < NUM_PORTS) begin : g_present
      assign index_pad[p] = i_wr_index[p];
      assign up_pad[p]    = i_port_up[p];
    end else begin : g_absent
      assign index_pad[p] = '0;
      assign up_pad[p]    = 1'b0;
    end
  end

  always_comb begin
    lowest_up = '0;
    for (int p = TDM_SLOTS - 1; p >= 0; p--) begin
      if (up_pad[p]) begin
        lowest_up = PORT_W'(p);
      end
    end
  end

  assign ref_up = up_pad[i_cfg.ref_port];
  assign active = ref_up ? i_cfg.ref_port : lowest_up;
  assign live = |up_pad;
  assign active_index = index_pad[active_r];
  assign source_index = arr_valid_r ? arr_time_r : active_index;

  // The reference choice is registered first, so the time base trails the
  // write index of its port by two cycles, and the array count likewise.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
      time_next_r <= SMP_IDX_W'(1);
      active_r <= '0;
      live_r <= 1'b0;
      arr_valid_r <= 1'b0;
      arr_live_r <= 1'b0;
    end else begin
      live_r <= live;
      arr_valid_r <= i_arr_valid;
      arr_live_r <= i_arr_live;
      if (i_arr_valid) begin
        active_r <= i_arr_element;
      end else if (live) begin
        active_r <= active;
      end
      if (live_r || arr_valid_r) begin
        time_r      <= source_index;
        time_next_r <= source_index + SMP_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    arr_time_r <= i_arr_time;
  end

  // Tic
  assign tic_low_sum = {1'b0, tic_next_r[HALF_W-1:0]} + (HALF_W + 1)'(i_cfg.tic_period);
  assign tic_fire    = i_cfg.tic_en && tic_hold_r == '0 && reached(tic_cmp_r);

  // The hold keeps a tic from firing until the upper half's increment has
  // caught up with the last change of TIC_NEXT
  always_ff @(posedge i_clk) begin
    tic_high_next_r <= tic_next_r[SMP_IDX_W-1:HALF_W] + HALF_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tic_next_r <= SMP_IDX_W'(TIC_MIN);
      tic_hold_r <= '0;
    end else if (i_cfg.tic_next_wr) begin
      tic_next_r <= {i_cfg.tic_next[SMP_IDX_W-1:2], 2'b00};
      tic_hold_r <= TIC_HOLD;
    end else if (tic_fire) begin
      tic_next_r[HALF_W-1:0] <= tic_low_sum[HALF_W-1:0];
      if (tic_low_sum[HALF_W]) begin
        tic_next_r[SMP_IDX_W-1:HALF_W] <= tic_high_next_r;
      end
      tic_hold_r <= TIC_HOLD;
    end else if (tic_hold_r != '0) begin
      tic_hold_r <= tic_hold_r - HOLD_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tic_cmp_r   <= '0;
      tic_r       <= 1'b0;
      tic_index_r <= '0;
      tic_count_r <= '0;
    end else begin
      tic_cmp_r <= compare(time_r, tic_next_r);
      tic_r     <= tic_fire;
      if (tic_fire) begin
        tic_index_r <= tic_next_r;
        tic_count_r <= tic_count_r + 32'd1;
      end
    end
  end

  // PPS: the end index trails the next index by two cycles
  assign pps_low_sum = {1'b0, pps_next_r[HALF_W-1:0]} + (HALF_W + 1)'(PPS_PERIOD);
  assign end_low_sum = {1'b0, pps_next_r[HALF_W-1:0]} + (HALF_W + 1)'(i_cfg.pps_width);
  assign pps_advance = pps_hold_r == '0 && reached(pps_end_cmp_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_next_r  <= '0;
      pps_carry_r <= 1'b0;
      pps_hold_r  <= PPS_HOLD;
      pps_width_r <= '0;
    end else begin
      pps_width_r <= i_cfg.pps_width;
      if (i_cfg.pps_next_wr) begin
        pps_next_r  <= i_cfg.pps_next;
        pps_carry_r <= 1'b0;
        pps_hold_r  <= PPS_HOLD;
      end else if (pps_advance) begin
        pps_next_r[HALF_W-1:0] <= pps_low_sum[HALF_W-1:0];
        pps_carry_r            <= pps_low_sum[HALF_W];
        pps_hold_r             <= PPS_HOLD;
      end else begin
        pps_next_r[SMP_IDX_W-1:HALF_W] <= pps_next_r[SMP_IDX_W-1:HALF_W] + HALF_W'(pps_carry_r);
        pps_carry_r                    <= 1'b0;
        if (pps_width_r != i_cfg.pps_width) begin
          pps_hold_r <= PPS_HOLD;
        end else if (pps_hold_r != '0) begin
          pps_hold_r <= pps_hold_r - HOLD_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_low_r       <= '0;
      end_carry_r     <= 1'b0;
      end_high_base_r <= '0;
      pps_end_r       <= '0;
      pps_start_cmp_r <= '0;
      pps_end_cmp_r   <= '0;
      pps_r           <= 1'b0;
    end else begin
      end_low_r <= end_low_sum[HALF_W-1:0];
      end_carry_r <= end_low_sum[HALF_W];
      end_high_base_r <= pps_next_r[SMP_IDX_W-1:HALF_W];
      pps_end_r <= {end_high_base_r + HALF_W'(end_carry_r), end_low_r};
      pps_start_cmp_r <= compare(time_r, pps_next_r);
      pps_end_cmp_r <= compare(time_r, pps_end_r);
      pps_r <= i_cfg.pps_en && pps_hold_r == '0 && reached(
          pps_start_cmp_r
      ) && !reached(
          pps_end_cmp_r
      );
    end
  end

  // Time mark of the active reference
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_index_r <= '0;
      mark_count_r <= '0;
      mark_evt_r   <= 1'b0;
    end else begin
      mark_evt_r <= i_mark_valid && live_r && i_mark_port == active_r;
      if (i_mark_valid && live_r && i_mark_port == active_r) begin
        mark_index_r <= i_mark_index;
        mark_count_r <= mark_count_r + 32'd1;
      end
    end
  end

  assign o_time = time_r;
  assign o_time_next = time_next_r;
  assign o_pps               = pps_r;
  assign o_tic               = tic_r;
  assign o_tic_index         = tic_index_r;
  assign o_evt_mark          = mark_evt_r;
  assign o_status.now        = time_r;
  assign o_status.active_ref = active_r;
  assign o_status.live       = arr_valid_r ? arr_live_r : live_r;
  assign o_status.tic_next   = tic_next_r;
  assign o_status.tic_count  = tic_count_r;
  assign o_status.pps_next   = pps_next_r;
  assign o_status.mark_index = mark_index_r;
  assign o_status.mark_count = mark_count_r;

  // Time-base checks
  // verilog_format: off
  a_tic_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tic_fire |=> !tic_fire [* 2])
    else $error("%m: tics closer than the compare pipeline allows");
  a_tic_pulse: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tic |=> !o_tic)
    else $error("%m: tic pulse longer than one cycle");
  a_time_follows_ref: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live_r && !arr_valid_r |=> time_r == $past(active_index))
    else $error("%m: time base did not follow the active reference");
  a_time_holds: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !live_r && !arr_valid_r |=> $stable(time_r))
    else $error("%m: time base moved with no port up");
  a_ref_preferred: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ref_up && !i_arr_valid |-> active == i_cfg.ref_port)
    else $error("%m: reference port up but not used");
  a_tic_high_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tic_fire |-> tic_high_next_r == tic_next_r[SMP_IDX_W-1:HALF_W] + HALF_W'(1))
    else $error("%m: tic advance with a stale upper half");
  // A failover between ports in array-off mode may move T back by a sample
  a_time_forward: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(arr_valid_r) || $past(arr_valid_r, 2) || $past(active_r) == $past(active_r, 2)
          |-> time_r >= $past(time_r))
    else $error("%m: time base stepped back");
  // verilog_format: on

endmodule
