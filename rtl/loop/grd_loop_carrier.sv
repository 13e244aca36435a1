// Carrier loop: Costas and FLL discriminators, carrier filter and aiding
//
// The dump's prompt angle and the channel's state give the PLL and FLL
// errors. Six gain products feed the FLL integrator or the second- or
// third-order PLL, whose rate then scales into the code and subcarrier aiding
// terms. The unit takes one dump at a time, so every register is loaded once
// per dump at its own stage, and all results are registered together at the
// last stage. The state and context inputs must hold for 15 cycles from the
// start pulse.
module grd_loop_carrier
  import grd_pkg::*;
  import grd_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                      i_start,
    input logic        [ANGLE_W-1:0] i_angle,
    input loop_state_t               i_state,
    input loop_ctx_t                 i_ctx,

    output logic                      o_valid,
    output logic signed [ DISC_W-1:0] o_disc_pll,
    output logic signed [ DISC_W-1:0] o_disc_fll,
    output logic        [ RATE_W-1:0] o_rate,
    output logic        [ RATE_W-1:0] o_aid_code,
    output logic        [ RATE_W-1:0] o_aid_sc,
    output logic        [ RATE_W-1:0] o_w1,
    output logic        [ RATE_W-1:0] o_w2,
    output logic                      o_fll,
    output logic        [COUNT_W-1:0] o_fll_count
);

  localparam int LAST = CARRIER_LAT - 1;
  localparam int FOLD_LSB = 15;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [LAST-1:0] stage_r;
  logic [  LAST:0] stage;

  assign stage = {stage_r[LAST-1:0], i_start};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= stage[LAST-1:0];
    end
  end

  logic fll;
  logic order3;
  assign fll    = i_state.fll;
  assign order3 = i_ctx.word0.carr_order3;

  // Discriminators. fold() keeps the low 31 bits of the angle as a signed
  // number, so the errors are bits [30:15] of the angle and of the difference.
  logic [FOLD_LSB+DISC_W-1:0] angle_step;
  logic signed [DISC_W-1:0] disc_pll_r;
  logic signed [DISC_W-1:0] disc_fll_r;

  assign angle_step = i_angle[FOLD_LSB+DISC_W-1:0] - i_state.angle[FOLD_LSB+DISC_W-1:0];

  always_ff @(posedge i_clk) begin
    if (stage[0]) begin
      disc_pll_r <= i_angle[FOLD_LSB+:DISC_W];
      disc_fll_r <= i_state.angle_valid ? angle_step[FOLD_LSB+:DISC_W] : '0;
    end
  end

  // Gain products
  logic signed [RATE_W-1:0] g_p1;
  logic signed [RATE_W-1:0] g_p2;
  logic signed [RATE_W-1:0] g_p3;
  logic signed [RATE_W-1:0] g_f0;
  logic signed [RATE_W-1:0] g_f1;
  logic signed [RATE_W-1:0] g_f2;
  logic        [       5:0] gain_valid;

  grd_loop_gain u_gain_p1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage[1]),
      .i_gain (i_ctx.profile.kp1),
      .i_err  (disc_pll_r),
      .o_valid(gain_valid[0]),
      .o_value(g_p1)
  );

  grd_loop_gain u_gain_p2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage[1]),
      .i_gain (i_ctx.profile.kp2),
      .i_err  (disc_pll_r),
      .o_valid(gain_valid[1]),
      .o_value(g_p2)
  );

  grd_loop_gain u_gain_p3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage[1]),
      .i_gain (i_ctx.profile.kp3),
      .i_err  (disc_pll_r),
      .o_valid(gain_valid[2]),
      .o_value(g_p3)
  );

  grd_loop_gain u_gain_f0 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage[1]),
      .i_gain (i_ctx.profile.kf0),
      .i_err  (disc_fll_r),
      .o_valid(gain_valid[3]),
      .o_value(g_f0)
  );

  grd_loop_gain u_gain_f1 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage[1]),
      .i_gain (i_ctx.profile.kf1),
      .i_err  (disc_fll_r),
      .o_valid(gain_valid[4]),
      .o_value(g_f1)
  );

  grd_loop_gain u_gain_f2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(stage[1]),
      .i_gain (i_ctx.profile.kf2),
      .i_err  (disc_fll_r),
      .o_valid(gain_valid[5]),
      .o_value(g_f2)
  );

  // Frequency lock count and the FLL-to-PLL handover
  logic [   DISC_W:0] fll_error;
  logic [COUNT_W-1:0] count_next;
  logic [COUNT_W-1:0] count_r;
  logic               fll_r;

  assign fll_error = disc_fll_r < 0 ? -(DISC_W + 1)'(disc_fll_r) : (DISC_W + 1)'(disc_fll_r);

  // Without a previous angle there is no frequency error, and the count holds
  always_comb begin
    count_next = i_state.fll_count;
    if (fll && i_state.angle_valid) begin
      if (fll_error <= (DISC_W + 1)'(i_ctx.profile.fll_thr)) begin
        count_next = i_state.fll_count == COUNT_MAX ? COUNT_MAX : i_state.fll_count + 1'b1;
      end else begin
        count_next = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage[1]) begin
      count_r <= count_next;
      fll_r   <= fll && count_next < i_ctx.profile.fll_count;
    end
  end

  // Carrier filter. Every sum is formed in full and saturated once, each add
  // over two stages (low half, then high half and saturation).
  logic [LOW_W:0] fll_low_r;
  logic [LOW_W:0] w2a_low_r;
  logic [LOW_W:0] w1a_low_r;
  logic [LOW_W:0] w2b_low_r;
  logic [LOW_W:0] w1b_low_r;
  logic [LOW_W:0] w1c_low_r;
  logic [LOW_W:0] rate_low_r;
  logic [WIDE_W-1:0] w2a_r;
  logic [WIDE_W-1:0] w1a_r;
  logic [WIDE_W-1:0] w1b_r;
  logic [WIDE_W-1:0] w2_term;
  logic [WIDE_W-1:0] w2_term_r;
  logic [RATE_W-1:0] w1_fll_r;
  logic [RATE_W-1:0] w2_new_r;
  logic [RATE_W-1:0] w1_new_r;
  logic [RATE_W-1:0] w2_out_r;
  logic [RATE_W-1:0] rate_r;

  assign w2_term = order3 ? wide(w2_new_r) : '0;

  always_ff @(posedge i_clk) begin
    if (stage[6]) begin
      fll_low_r <= add_low(wide(i_state.w1), wide(g_f0));
      w2a_low_r <= add_low(wide(i_state.w2), wide(g_p3));
      w1a_low_r <= add_low(wide(i_state.w1), wide(g_p2));
    end
    if (stage[7]) begin
      w1_fll_r <= sat_rate(add_high(wide(i_state.w1), wide(g_f0), fll_low_r));
      w2a_r    <= add_high(wide(i_state.w2), wide(g_p3), w2a_low_r);
      w1a_r    <= add_high(wide(i_state.w1), wide(g_p2), w1a_low_r);
    end
    if (stage[8]) begin
      w2b_low_r <= add_low(w2a_r, wide(g_f2));
      w1b_low_r <= add_low(w1a_r, wide(g_f1));
    end
    if (stage[9]) begin
      w2_new_r <= sat_rate(add_high(w2a_r, wide(g_f2), w2b_low_r));
      w1b_r    <= add_high(w1a_r, wide(g_f1), w1b_low_r);
    end
    if (stage[10]) begin
      w1c_low_r <= add_low(w1b_r, w2_term);
      w2_term_r <= w2_term;
    end
    if (stage[11]) begin
      if (fll) begin
        w1_new_r <= w1_fll_r;
        w2_out_r <= '0;
      end else begin
        w1_new_r <= sat_rate(add_high(w1b_r, w2_term_r, w1c_low_r));
        w2_out_r <= order3 ? w2_new_r : i_state.w2;
      end
    end
    if (stage[12]) begin
      rate_low_r <= add_low(wide(w1_new_r), wide(g_p1));
    end
    if (stage[13]) begin
      rate_r <= fll ? w1_new_r : sat_rate(add_high(wide(w1_new_r), wide(g_p1), rate_low_r));
    end
  end

  // Code aiding: r_c AID_CODE over unsigned 16-bit slices of the rate. The
  // top slice is signed, so AID_CODE 2^16 comes off the high product when
  // the rate is negative. The aiding settings are copied first, so the
  // multipliers see local registers.
  logic [      15:0] aid_gain_r;
  logic [       3:0] aid_shift_r;
  logic [ BOC_W-1:0] ratio_r;
  logic [      31:0] aid_low;
  logic [      31:0] aid_mid;
  logic [      31:0] aid_high;
  logic              aid_negative_r;
  logic [      48:0] aid_sum_r;
  logic [      31:0] aid_high_signed_r;
  logic [     63:16] aid_product_r;
  logic [RATE_W-1:0] aid_code_r;

  grd_loop_mul #(
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_aid_low (
      .i_clk    (i_clk),
      .i_a      (rate_r[15:0]),
      .i_b      (aid_gain_r),
      .o_product(aid_low)
  );

  grd_loop_mul #(
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_aid_mid (
      .i_clk    (i_clk),
      .i_a      (rate_r[31:16]),
      .i_b      (aid_gain_r),
      .o_product(aid_mid)
  );

  grd_loop_mul #(
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_aid_high (
      .i_clk    (i_clk),
      .i_a      (rate_r[47:32]),
      .i_b      (aid_gain_r),
      .o_product(aid_high)
  );

  always_ff @(posedge i_clk) begin
    if (stage[13]) begin
      aid_gain_r  <= i_ctx.word1.aid_code;
      aid_shift_r <= i_ctx.word1.aid_shift;
      ratio_r     <= i_ctx.boc_ratio;
    end
    if (stage[14]) begin
      aid_negative_r <= rate_r[RATE_W-1];
    end
    if (stage[18]) begin
      aid_sum_r         <= 49'(aid_low) + {1'b0, aid_mid, 16'h0000};
      aid_high_signed_r <= aid_high - (aid_negative_r ? {aid_gain_r, 16'h0000} : 32'h0);
    end
    if (stage[19]) begin
      aid_product_r <= {aid_high_signed_r + 32'(aid_sum_r[48:32]), aid_sum_r[31:16]};
    end
    if (stage[20]) begin
      aid_code_r <= $signed(aid_product_r[63:16]) >>> aid_shift_r;
    end
  end

  // Subcarrier aiding: BOC_RATIO times the code aiding, at most 53 bits
  localparam int BOC_SUM_W = RATE_W + BOC_W + 1;

  logic [15+BOC_W:0] boc_low_r;
  logic [15+BOC_W:0] boc_mid_r;
  logic signed [16+BOC_W:0] boc_high_r;
  logic [32+BOC_W:0] boc_part_r;
  logic signed [BOC_SUM_W-1:0] boc_sum_r;
  logic [RATE_W-1:0] aid_sc;

  always_comb begin
    logic [BOC_SUM_W-RATE_W:0] top;
    top    = boc_sum_r[BOC_SUM_W-1:RATE_W-1];
    aid_sc = boc_sum_r[RATE_W-1:0];
    if (top != '0 && top != '1) begin
      aid_sc = boc_sum_r[BOC_SUM_W-1] ? {1'b1, {(RATE_W - 1) {1'b0}}}
          : {1'b0, {(RATE_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage[21]) begin
      boc_low_r  <= aid_code_r[15:0] * ratio_r;
      boc_mid_r  <= aid_code_r[31:16] * ratio_r;
      boc_high_r <= $signed(aid_code_r[47:32]) * $signed({1'b0, ratio_r});
    end
    if (stage[22]) begin
      boc_part_r <= (32 + BOC_W + 1)'(boc_low_r) + {boc_mid_r, 16'h0000};
    end
    if (stage[23]) begin
      boc_sum_r <= {
        (BOC_SUM_W - 32)'(boc_high_r) + (BOC_SUM_W - 32)'(boc_part_r[32+BOC_W:32]), boc_part_r[31:0]
      };
    end
  end

  // Results
  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= stage[LAST];
    end
  end

  // The errors and the lock count are copied half way, because the next dump
  // reloads them before this one reaches the last stage
  logic signed [ DISC_W-1:0] disc_pll_mid_r;
  logic signed [ DISC_W-1:0] disc_fll_mid_r;
  logic                      fll_mid_r;
  logic        [COUNT_W-1:0] count_mid_r;

  always_ff @(posedge i_clk) begin
    if (stage[10]) begin
      disc_pll_mid_r <= disc_pll_r;
      disc_fll_mid_r <= disc_fll_r;
      fll_mid_r      <= fll_r;
      count_mid_r    <= count_r;
    end
    if (stage[LAST]) begin
      o_disc_pll  <= disc_pll_mid_r;
      o_disc_fll  <= disc_fll_mid_r;
      o_rate      <= rate_r;
      o_aid_sc    <= aid_sc;
      o_w1        <= w1_new_r;
      o_w2        <= w2_out_r;
      o_fll       <= fll_mid_r;
      o_fll_count <= count_mid_r;
    end
  end

  assign o_valid    = valid_r;
  assign o_aid_code = aid_code_r;

  // Fields read by the other late units, and the fraction below the errors
  logic unused_inputs;
  assign unused_inputs = ^{
    i_state.lock,
    i_ctx.lock_clear,
    i_state.u,
    i_state.v,
    i_state.diff_filt,
    i_state.spacing_filt,
    i_state.bj_early,
    i_state.bj_late,
    i_state.track,
    i_ctx.track,
    i_ctx.commit,
    i_ctx.wide,
    i_ctx.ofs_very_early,
    i_ctx.ofs_very_late,
    i_angle[ANGLE_W-1:FOLD_LSB+DISC_W],
    i_state.angle[ANGLE_W-1:FOLD_LSB+DISC_W],
    angle_step[FOLD_LSB-1:0],
    aid_sum_r[15:0]
  };

  // Gains arrive on their stage
  // verilog_format: off
  a_gain_timing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gain_valid == {6{stage_r[5]}})
    else $error("%m: gain products out of step with the filter stages");
  a_dump_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> stage_r[LOOP_DUMP_INTERVAL-2:0] == '0)
    else $error("%m: dumps started less than 16 cycles apart");
  // verilog_format: on

endmodule
