// Double estimator and bump-jumping: combined range, DLL-to-SLL correction,
// adaptive spacing and the jump counters
//
// The difference of the subcarrier phase and BOC_RATIO times the code phase
// gives the combined range and, filtered, the correction of the subcarrier
// onto the code estimate. The spacing filter then moves towards NARROW unless
// a correction has just reset it to wide. The very early and very late
// magnitudes drive the jump counters. One dump at a time, results registered
// together at the last stage.
module grd_loop_de
  import grd_pkg::*;
  import grd_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_start,
    input logic        [SUBCHIP_W-1:0] i_code_ext,
    input logic        [  PHASE_W-1:0] i_code_phase,
    input logic        [SUBCHIP_W-1:0] i_sc_count,
    input logic        [  PHASE_W-1:0] i_sc_phase,
    input logic        [ CORDIC_W-1:0] i_mag_prompt,
    input logic        [ CORDIC_W-1:0] i_mag_very_early,
    input logic        [ CORDIC_W-1:0] i_mag_very_late,
    input loop_state_t                 i_state,
    input loop_ctx_t                   i_ctx,

    output logic                        o_valid,
    output logic        [         63:0] o_range,
    output logic signed [   DISC_W-1:0] o_diff,
    output logic        [   FILT_W-1:0] o_diff_filt,
    output logic                        o_correction,
    output logic        [         63:0] o_sc_step,
    output logic        [   FILT_W-1:0] o_spacing_filt,
    output logic                        o_spacing_en,
    output logic        [SPACING_W-1:0] o_spacing,
    output logic                        o_jump,
    output logic        [         63:0] o_code_step,
    output logic        [  COUNT_W-1:0] o_bj_early,
    output logic        [  COUNT_W-1:0] o_bj_late
);

  localparam int LAST = DE_LAT - 1;
  localparam int STEP_SHIFT = 40;
  localparam logic signed [DISC_W-1:0] HALF_SUBCHIP = 16'sd8192;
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

  logic double;
  logic bump;
  assign double = i_ctx.track == TRACK_DE;
  assign bump   = i_ctx.track == TRACK_BJ;

  // Phases of the dump: the epoch-extended code phase C_ext, of which only
  // the low 16 bits of the chip count matter, and the subcarrier phase S
  logic [63:0] code_r;
  logic [63:0] sc_r;

  always_ff @(posedge i_clk) begin
    if (stage[0]) begin
      code_r <= {i_code_ext, i_code_phase};
      sc_r   <= {i_sc_count, i_sc_phase};
    end
  end

  // R C_ext modulo 2^64 over 16-bit slices of the code phase
  logic [BOC_W-1:0] ratio;
  logic [15+BOC_W:0] rc_part_r[4];
  logic [32+BOC_W:0] rc_low_r;
  logic [31:0] rc_high_r;
  logic [63:0] rc_r;

  assign ratio = i_ctx.boc_ratio;

  always_ff @(posedge i_clk) begin
    if (stage[1]) begin
      for (int k = 0; k < 4; k++) begin
        rc_part_r[k] <= 16'(code_r >> (16 * k)) * ratio;
      end
    end
    if (stage[2]) begin
      rc_low_r  <= (33 + BOC_W)'(rc_part_r[0]) + {rc_part_r[1], 16'h0000};
      rc_high_r <= 32'(rc_part_r[2]) + {rc_part_r[3][15:0], 16'h0000};
    end
    if (stage[3]) begin
      rc_r <= {rc_high_r + 32'(rc_low_r[32+BOC_W:32]), rc_low_r[31:0]};
    end
  end

  // delta = S - R C, in two halves
  logic [32:0] delta_low_r;
  logic [63:0] delta_r;

  always_ff @(posedge i_clk) begin
    if (stage[4]) begin
      delta_low_r <= {1'b0, sc_r[31:0]} - {1'b0, rc_r[31:0]};
    end
    if (stage[5]) begin
      delta_r <= {sc_r[63:32] - rc_r[63:32] - 32'(delta_low_r[32]), delta_low_r[31:0]};
    end
  end

  // Whole sub-chips n, delta_14, and -delta for the correction step
  logic [SUBCHIP_W-1:0] whole_r;
  logic signed [DISC_W-1:0] diff_r;
  logic signed [30:0] diff_wide;
  logic [32:0] step_low_r;
  logic [63:0] step_r;

  assign diff_wide = 31'($signed(delta_r[63:34])) + 31'(delta_r[33]);

  always_ff @(posedge i_clk) begin
    if (stage[6]) begin
      whole_r    <= delta_r[63:48] + 16'(delta_r[47]);
      step_low_r <= 33'(0) - {1'b0, delta_r[31:0]};
      if (diff_wide > 31'sd32767) begin
        diff_r <= 16'sh7FFF;
      end else if (diff_wide < -31'sd32768) begin
        diff_r <= 16'sh8000;
      end else begin
        diff_r <= diff_wide[DISC_W-1:0];
      end
    end
  end

  // Range residual delta - n 2^48, within half a sub-chip
  logic [63:0] range_r;

  always_ff @(posedge i_clk) begin
    if (stage[7]) begin
      range_r <= ratio == '0 ? '0 : {delta_r[63:48] - whole_r, delta_r[47:0]};
      step_r  <= {32'(0) - delta_r[63:32] - 32'(step_low_r[32]), step_low_r[31:0]};
    end
  end

  // Filter products. Each first-order filter multiplies a difference by its
  // coefficient, formed as two products so that each fits a 16 x 16 multiply:
  // (delta_14 - (F >>> 16)) ALPHA and (NARROW - (SF >>> 16)) BETA.
  logic [31:0] diff_new_product;
  logic [31:0] diff_old_product;
  logic [31:0] spacing_new_product;
  logic [31:0] spacing_old_product;

  grd_loop_mul #(
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_diff_new (
      .i_clk    (i_clk),
      .i_a      (diff_r),
      .i_b      (i_ctx.profile.alpha),
      .o_product(diff_new_product)
  );

  grd_loop_mul #(
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_diff_old (
      .i_clk    (i_clk),
      .i_a      (i_state.diff_filt[31:16]),
      .i_b      (i_ctx.profile.alpha),
      .o_product(diff_old_product)
  );

  grd_loop_mul #(
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_spacing_new (
      .i_clk    (i_clk),
      .i_a      (16'(i_ctx.profile.narrow)),
      .i_b      (i_ctx.profile.beta),
      .o_product(spacing_new_product)
  );

  grd_loop_mul #(
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_spacing_old (
      .i_clk    (i_clk),
      .i_a      (i_state.spacing_filt[31:16]),
      .i_b      (i_ctx.profile.beta),
      .o_product(spacing_old_product)
  );

  // Differences of the products, then the filter sums
  logic signed [FILT_W:0] diff_product_r;
  logic [FILT_W-1:0] spacing_product_r;
  logic signed [FILT_W+1:0] diff_sum;
  logic [FILT_W-1:0] diff_filt_r;
  logic [FILT_W-1:0] spacing_sum_r;

  assign diff_sum = (FILT_W + 2)'($signed(i_state.diff_filt)) + (FILT_W + 2)'(diff_product_r);

  always_ff @(posedge i_clk) begin
    if (stage[11]) begin
      diff_product_r <= (FILT_W + 1)'($signed(
          diff_new_product
      )) - (FILT_W + 1)'($signed(
          diff_old_product
      ));
      spacing_product_r <= spacing_new_product - spacing_old_product;
    end
    if (stage[12]) begin
      if (diff_sum > $signed((FILT_W + 2)'(32'h7FFF_FFFF))) begin
        diff_filt_r <= 32'h7FFF_FFFF;
      end else if (diff_sum < -$signed((FILT_W + 2)'(33'h0_8000_0000))) begin
        diff_filt_r <= 32'h8000_0000;
      end else begin
        diff_filt_r <= diff_sum[FILT_W-1:0];
      end
      spacing_sum_r <= i_state.spacing_filt + spacing_product_r;
    end
  end

  // Correction when the filtered difference reaches half a sub-chip. A commit
  // dump filters but decides no correction.
  logic signed [DISC_W-1:0] diff_subchips;
  logic correction_r;
  logic [FILT_W-1:0] diff_out_r;
  logic [FILT_W-1:0] spacing_out_r;

  logic correct;

  assign diff_subchips = diff_filt_r[31:16];
  assign correct = i_ctx.word0.de_corr && !i_ctx.commit
      && (diff_subchips >= HALF_SUBCHIP || diff_subchips <= -HALF_SUBCHIP);

  always_ff @(posedge i_clk) begin
    if (stage[13]) begin
      correction_r <= double && correct;
      diff_out_r <= '0;
      spacing_out_r <= i_state.spacing_filt;
      if (double) begin
        if (correct) begin
          spacing_out_r <= {5'd0, i_ctx.wide, 16'h0000};
        end else begin
          diff_out_r <= diff_filt_r;
          if (i_ctx.word0.adapt) begin
            spacing_out_r <= spacing_sum_r;
          end
        end
      end
    end
  end

  // Spacing quantized to steps of 2^STEP_LOG2 above NARROW
  logic signed [     DISC_W:0] above_r;
  logic        [SPACING_W-1:0] above_steps;
  logic        [SPACING_W-1:0] spacing_r;
  logic                        spacing_en_r;

  assign above_steps = SPACING_W'(above_r) & ({SPACING_W{1'b1}} << i_ctx.profile.step_log2);

  always_ff @(posedge i_clk) begin
    if (stage[14]) begin
      above_r <= (DISC_W + 1)'($signed(spacing_out_r[31:16])) -
          $signed((DISC_W + 1)'(i_ctx.profile.narrow));
    end
    if (stage[15]) begin
      spacing_en_r <= double && i_ctx.word0.adapt;
      if (!(double && i_ctx.word0.adapt)) begin
        spacing_r <= '0;
      end else if (above_r <= 0) begin
        spacing_r <= i_ctx.profile.narrow;
      end else begin
        spacing_r <= i_ctx.profile.narrow + above_steps;
      end
    end
  end

  // Bump-jumping counters. The compare is made at the start, when the
  // magnitudes are given, and the counters late, close to the results. A
  // commit dump updates the counters but decides no jump.
  localparam logic signed [TAP_OFS_W-1:0] STEP_LIMIT = TAP_OFS_W'(512);

  // Jump of one tap offset, at most two chips (2^49) either way
  function automatic logic [63:0] jump_step(logic [TAP_OFS_W-1:0] ofs);
    logic signed [TAP_OFS_W-1:0] clamped;
    clamped = $signed(ofs);
    if ($signed(ofs) > STEP_LIMIT) begin
      clamped = STEP_LIMIT;
    end else if ($signed(ofs) < -STEP_LIMIT) begin
      clamped = -STEP_LIMIT;
    end
    return 64'(clamped) << STEP_SHIFT;
  endfunction

  logic early_wins_r;
  logic late_wins_r;
  logic [COUNT_W-1:0] early_r;
  logic [COUNT_W-1:0] late_r;
  logic [COUNT_W-1:0] early_count;
  logic [COUNT_W-1:0] late_count;
  logic jump_r;
  logic [63:0] code_step_r;
  logic [COUNT_W-1:0] early_out_r;
  logic [COUNT_W-1:0] late_out_r;
  logic [COUNT_W-1:0] threshold;

  assign threshold = i_ctx.profile.bj_thr;

  always_ff @(posedge i_clk) begin
    if (stage[0]) begin
      early_wins_r <= i_mag_very_early > i_mag_prompt && i_mag_very_early >= i_mag_very_late;
      late_wins_r  <= !(i_mag_very_early > i_mag_prompt && i_mag_very_early >= i_mag_very_late)
          && i_mag_very_late > i_mag_prompt;
    end
  end

  always_comb begin
    early_count = i_state.bj_early == '0 ? '0 : i_state.bj_early - 1'b1;
    late_count  = i_state.bj_late == '0 ? '0 : i_state.bj_late - 1'b1;
    if (early_wins_r) begin
      early_count = i_state.bj_early == COUNT_MAX ? COUNT_MAX : i_state.bj_early + 1'b1;
    end
    if (late_wins_r) begin
      late_count = i_state.bj_late == COUNT_MAX ? COUNT_MAX : i_state.bj_late + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage[9]) begin
      early_r <= early_count;
      late_r  <= late_count;
    end
    if (stage[10]) begin
      jump_r      <= 1'b0;
      code_step_r <= '0;
      early_out_r <= '0;
      late_out_r  <= '0;
      if (bump) begin
        early_out_r <= early_r;
        late_out_r  <= late_r;
        if (!i_ctx.commit && threshold != '0 && early_r >= threshold) begin
          jump_r      <= 1'b1;
          code_step_r <= jump_step(i_ctx.ofs_very_early);
          early_out_r <= '0;
          late_out_r  <= '0;
        end else if (!i_ctx.commit && threshold != '0 && late_r >= threshold) begin
          jump_r      <= 1'b1;
          code_step_r <= jump_step(i_ctx.ofs_very_late);
          early_out_r <= '0;
          late_out_r  <= '0;
        end
      end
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

  always_ff @(posedge i_clk) begin
    if (stage[LAST]) begin
      o_range        <= range_r;
      o_diff         <= diff_r;
      o_diff_filt    <= diff_out_r;
      o_correction   <= correction_r;
      o_sc_step      <= correction_r ? step_r : '0;
      o_spacing_filt <= spacing_out_r;
      o_spacing_en   <= spacing_en_r;
      o_spacing      <= spacing_r;
      o_jump         <= jump_r;
      o_code_step    <= code_step_r;
      o_bj_early     <= early_out_r;
      o_bj_late      <= late_out_r;
    end
  end

  assign o_valid = valid_r;

  // Fields read by the other late units
  logic unused_inputs;
  assign unused_inputs = ^{
    i_state.lock,
    i_ctx.lock_clear,
    i_state.angle,
    i_state.angle_valid,
    i_state.fll,
    i_state.fll_count,
    i_state.w1,
    i_state.w2,
    i_state.u,
    i_state.v,
    i_state.track,
    i_ctx.profile.kp1,
    i_ctx.profile.kp2,
    i_ctx.profile.kp3,
    i_ctx.profile.kf0,
    i_ctx.profile.kf1,
    i_ctx.profile.kf2,
    i_ctx.profile.kd1,
    i_ctx.profile.kd2,
    i_ctx.profile.ks1,
    i_ctx.profile.ks2,
    i_ctx.profile.fll_thr,
    i_ctx.profile.fll_count,
    i_ctx.word0,
    i_ctx.word1,
    rc_part_r[3][15+BOC_W:16]
  };

  // verilog_format: off
  a_dump_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> stage_r[LOOP_DUMP_INTERVAL-2:0] == '0)
    else $error("%m: dumps started less than 16 cycles apart");
  a_spacing_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage[15] && double && i_ctx.word0.adapt |-> above_r < 2048)
    else $error("%m: filtered spacing past the tap offset range");
  // verilog_format: on

endmodule
