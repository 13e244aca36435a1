// Lock supervisor of the loop engine
//
// We start with the loop state at the context window and run the C/N0
// estimator, the phase error filter and the side-tap counters of the
// false-lock monitor from the dump alone. The decisions that depend on the filters
// (frequency lock, jump, correction and the bump-jumping counters) wait for
// i_decide, when the carrier and double-estimator results are out, and the
// results then hold until the loop engine writes the update and the state.
// Bit and symbol synchronization run beside it in grd_loop_sync.
module grd_loop_lock
  import grd_pkg::*;
  import grd_loop_pkg::*;
  import grd_loop_log_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Context window (ST_LATE)
    input logic                                    i_start,
    input lock_state_t                             i_state,
    input loop_ctx_t                               i_ctx,
    input logic        [          31:0]            i_word2,
    input logic        [          31:0]            i_word3,
    input logic        [   DFLAG_W-1:0]            i_flags,
    input logic        [           7:0]            i_epoch,
    input logic        [ OVL_IDX_W-1:0]            i_ovl_idx,
    input logic                                    i_ovl_en,
    input logic        [CODE_LEN_W-1:0]            i_ovl_len,
    input logic        [ OVL_IDX_W-1:0]            i_ovl_offset,
    input logic        [           1:0][ACC_W-1:0] i_prompt,
    input logic        [           1:0][ACC_W-1:0] i_noise,
    input logic        [           1:0][ACC_W-1:0] i_very_early,
    input logic        [           1:0][ACC_W-1:0] i_very_late,
    input logic        [           1:0][ACC_W-1:0] i_side_early,
    input logic        [           1:0][ACC_W-1:0] i_side_late,
    input logic        [   ANGLE_W-1:0]            i_angle,
    input logic        [      NS_W-1:0]            i_prescale,
    input logic        [ TAP_OFS_W-1:0]            i_ofs_side_early,
    input logic        [ TAP_OFS_W-1:0]            i_ofs_side_late,

    // Filter results
    input logic               i_decide,
    input logic               i_fll,
    input logic               i_jump,
    input logic               i_correction,
    input logic [ DISC_W-1:0] i_diff,
    input logic [COUNT_W-1:0] i_bj_early,
    input logic [COUNT_W-1:0] i_bj_late,

    output lock_out_t o_lock
);

  localparam int STEPS = 16;
  localparam int BEAT_WIN = 69;

  logic [STEPS-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else begin
      step_r <= {step_r[STEPS-2:0], i_start};
    end
  end

  // Log in units of 2^-8 octave, split into leading one and table stages
  function automatic logic [5:0] leading_one(logic [POWER_W-1:0] x);
    logic [5:0] e;
    e = '0;
    for (int b = 0; b < POWER_W; b++) begin
      if (x[b]) begin
        e = 6'(b);
      end
    end
    return e;
  endfunction

  function automatic logic [2*TAP_W-1:0] square(logic signed [TAP_W-1:0] x);
    logic signed [2*TAP_W-1:0] extended;
    extended = 32'(x);
    return extended * extended;
  endfunction

  function automatic logic signed [TAP_W-1:0] prescale(logic [ACC_W-1:0] x, logic [NS_W-1:0] ns);
    logic signed [ACC_W-1:0] shifted;
    shifted = $signed(x) >>> ns;
    if (shifted > 24'sd32767) begin
      return 16'sh7fff;
    end else if (shifted < -24'sd32768) begin
      return 16'sh8000;
    end
    return shifted[TAP_W-1:0];
  endfunction

  // Capture at the context window
  lock_state_t                   state_r;
  loop_profile_t                 profile_r;
  loop_word2_t                   word2_r;
  logic          [          7:0] fl_ratio_r;
  logic          [          7:0] fl_skew_r;
  track_mode_e                   track_r;
  logic                          clear_r;
  logic          [    BOC_W-1:0] boc_r;
  logic                          commit_r;
  logic                          host_step_r;
  logic          [     NS_W-1:0] ns_r;
  logic signed   [    TAP_W-1:0] tap_r       [4];
  logic          [TAP_OFS_W-1:0] ofs_early_r;
  logic          [TAP_OFS_W-1:0] ofs_late_r;
  logic          [         16:0] phase_err_r;
  logic          [          3:0] k_phase_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      logic signed [DISC_W-1:0] e_p;
      state_r     <= i_state;
      profile_r   <= i_ctx.profile;
      word2_r     <= i_word2;
      fl_ratio_r  <= i_word3[7:0];
      fl_skew_r   <= i_word3[23:16];
      track_r     <= i_ctx.track;
      clear_r     <= i_ctx.lock_clear;
      boc_r       <= i_ctx.boc_ratio;
      commit_r    <= i_flags[DFLAG_COMMIT];
      host_step_r <= i_flags[DFLAG_HOST_STEP];
      ns_r        <= i_prescale;
      ofs_early_r <= i_ofs_side_early;
      ofs_late_r  <= i_ofs_side_late;

      // The phase filter's shift is clamped at capture, which keeps the
      // compare and its fan-out to the shifter off the pf_r adder's path.
      k_phase_r   <= i_ctx.profile.pl_log2 > 4'd8 ? 4'd8 : i_ctx.profile.pl_log2;

      // fold() reads the low 31 bits of the angle as signed, so e_p is [30:15]
      e_p = i_angle[30:15];
      phase_err_r <= e_p[DISC_W-1] ? 17'(-$signed({e_p[DISC_W-1], e_p})) : 17'(e_p);
    end
  end

  // Prescaled prompt and noise taps, then their powers
  logic [2*TAP_W-1:0] square_r  [4];
  logic [POWER_W-1:0] power_p_r;
  logic [POWER_W-1:0] power_n_r;
  logic [  2*TAP_W:0] sum_p_r;
  logic [  2*TAP_W:0] sum_n_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      tap_r[0] <= prescale(i_prompt[0], i_prescale);
      tap_r[1] <= prescale(i_prompt[1], i_prescale);
      tap_r[2] <= prescale(i_noise[0], i_prescale);
      tap_r[3] <= prescale(i_noise[1], i_prescale);
    end
    if (step_r[0]) begin
      for (int k = 0; k < 4; k++) begin
        square_r[k] <= square(tap_r[k]);
      end
    end
    if (step_r[1]) begin
      sum_p_r <= {1'b0, square_r[0]} + {1'b0, square_r[1]};
      sum_n_r <= {1'b0, square_r[2]} + {1'b0, square_r[3]};
    end
    if (step_r[2]) begin
      power_p_r <= POWER_W'(sum_p_r) << {ns_r, 1'b0};
      power_n_r <= POWER_W'(sum_n_r) << {ns_r, 1'b0};
    end
  end

  // Power sums, SP - (SP >> K) + P in two halves
  localparam int HALF = POWER_W / 2;

  logic [3:0] k_avg;
  logic [POWER_W-1:0] drop_inv_p_r;
  logic [POWER_W-1:0] drop_inv_n_r;
  logic [HALF+1:0] low_p_r;
  logic [HALF+1:0] low_n_r;
  logic [HALF-1:0] high_p_r;
  logic [HALF-1:0] high_n_r;
  logic [POWER_W-1:0] sp_r;
  logic [POWER_W-1:0] sn_r;

  assign k_avg = profile_r.cn0_log2 > 4'd10 ? 4'd10 : profile_r.cn0_log2;

  // Keep the drop inverted, so that -drop is ~drop + 1 with the 1 added in the
  // low half. Inverting after a cast to the low sum's width would flip its
  // carry bits as well.
  always_ff @(posedge i_clk) begin
    if (step_r[2]) begin
      drop_inv_p_r <= ~(state_r.sp >> k_avg);
      drop_inv_n_r <= ~(state_r.sn >> k_avg);
    end
    if (step_r[3]) begin
      low_p_r  <= {2'b00, state_r.sp[HALF-1:0]} + {2'b00, drop_inv_p_r[HALF-1:0]}
          + {2'b00, power_p_r[HALF-1:0]} + (HALF + 2)'(1);
      low_n_r  <= {2'b00, state_r.sn[HALF-1:0]} + {2'b00, drop_inv_n_r[HALF-1:0]}
          + {2'b00, power_n_r[HALF-1:0]} + (HALF + 2)'(1);
      high_p_r <= state_r.sp[POWER_W-1:HALF] + drop_inv_p_r[POWER_W-1:HALF]
          + power_p_r[POWER_W-1:HALF];
      high_n_r <= state_r.sn[POWER_W-1:HALF] + drop_inv_n_r[POWER_W-1:HALF]
          + power_n_r[POWER_W-1:HALF];
    end
    if (step_r[4]) begin
      sp_r <= {high_p_r + {{(HALF - 2) {1'b0}}, low_p_r[HALF+1:HALF]}, low_p_r[HALF-1:0]};
      sn_r <= {high_n_r + {{(HALF - 2) {1'b0}}, low_n_r[HALF+1:HALF]}, low_n_r[HALF-1:0]};
    end
  end

  // Signal power D = SP - SN, again in two halves
  logic [HALF:0] diff_low_r;
  logic [POWER_W-1:0] diff_r;
  logic diff_pos_r;
  logic [POWER_W-1:0] sn_hold_r;

  always_ff @(posedge i_clk) begin
    if (step_r[5]) begin
      diff_low_r <= {1'b0, sp_r[HALF-1:0]} - {1'b0, sn_r[HALF-1:0]};
    end
    if (step_r[6]) begin
      logic [HALF:0] high;
      high = {1'b0, sp_r[POWER_W-1:HALF]} - {1'b0, sn_r[POWER_W-1:HALF]}
          - (HALF + 1)'(diff_low_r[HALF]);
      diff_r     <= {high[HALF-1:0], diff_low_r[HALF-1:0]};
      diff_pos_r <= !high[HALF] && {high[HALF-1:0], diff_low_r[HALF-1:0]} != '0;
      sn_hold_r  <= sn_r;
    end
  end

  // Logs: leading one, normalization, table
  logic [        5:0] e_d_r;
  logic [        5:0] e_n_r;
  logic [        7:0] f_d_r;
  logic [        7:0] f_n_r;
  logic [   LG_W-1:0] lg_d_r;
  logic [   LG_W-1:0] lg_n_r;
  logic               diff_pos_hold_r;
  logic               noise_pos_r;
  logic [POWER_W-1:0] norm_d;
  logic [POWER_W-1:0] norm_n;

  assign norm_d = diff_r << (6'd63 - e_d_r);
  assign norm_n = sn_hold_r << (6'd63 - e_n_r);

  always_ff @(posedge i_clk) begin
    if (step_r[7]) begin
      e_d_r <= leading_one(diff_r);
      e_n_r <= leading_one(sn_hold_r);
    end
    if (step_r[8]) begin
      f_d_r <= norm_d[62:55];
      f_n_r <= norm_n[62:55];
    end
    if (step_r[9]) begin
      lg_d_r          <= diff_pos_r ? {2'b00, e_d_r, LOG2T[f_d_r]} : '0;
      lg_n_r          <= sn_hold_r != '0 ? {2'b00, e_n_r, LOG2T[f_n_r]} : '0;
      diff_pos_hold_r <= diff_pos_r;
      noise_pos_r     <= sn_hold_r != '0;
    end
  end

  // C/N0 in 0.1 dB-Hz: 7706 d is d octaves in units of 2^-16 of 0.1 dB
  localparam logic [15:0] DB_PER_LG = 16'd7706;

  logic signed [ LG_W-1:0] lg_diff_r;
  logic                    cn0_valid_r;
  logic signed [     31:0] cn0_prod_r;
  logic        [CN0_W-1:0] cn0_r;

  always_ff @(posedge i_clk) begin
    if (step_r[10]) begin
      lg_diff_r   <= diff_pos_hold_r && noise_pos_r ? $signed(lg_d_r - lg_n_r) : '0;
      cn0_valid_r <= diff_pos_hold_r && noise_pos_r;
    end
    if (step_r[11]) begin
      cn0_prod_r <= 32'(lg_diff_r) * $signed(32'(DB_PER_LG));
    end
    if (step_r[12]) begin
      logic signed [17:0] value;
      value = 18'((cn0_prod_r + 32'sd32768) >>> 16) + 18'($signed(word2_r.cn0_ofs));
      if (!cn0_valid_r || value < 0) begin
        cn0_r <= '0;
      end else if (value > 18'sd1023) begin
        cn0_r <= '1;
      end else begin
        cn0_r <= value[CN0_W-1:0];
      end
    end
  end

  // Code lock and loss of lock
  logic              cl_r;
  logic [LOSS_W-1:0] lc_r;
  logic              loss_r;

  always_ff @(posedge i_clk) begin
    if (step_r[13]) begin
      logic [      11:0] on_level;
      logic [      11:0] off_level;
      logic              cl;
      logic [LOSS_W-1:0] lc;
      on_level = 12'(profile_r.cl_on) * 12'd10;
      off_level = 12'(profile_r.cl_off) * 12'd10;
      cl = state_r.cl;
      if (!state_r.cl && 12'(cn0_r) >= on_level) begin
        cl = 1'b1;
      end else if (state_r.cl && 12'(cn0_r) < off_level) begin
        cl = 1'b0;
      end
      lc = cl ? '0 : (state_r.lc == '1 ? state_r.lc : state_r.lc + 1'b1);
      cl_r   <= cl;
      lc_r   <= lc;
      loss_r <= word2_r.loss_limit != '0 && lc >= {word2_r.loss_limit, 4'h0};
    end
  end

  // Phase error average and the lock candidate before the frequency lock
  logic [PHASE_SUM_W-1:0] pf_r;
  logic pl_candidate_r;

  always_ff @(posedge i_clk) begin
    if (step_r[0]) begin
      pf_r <= state_r.pf - (state_r.pf >> k_phase_r) + PHASE_SUM_W'(phase_err_r);
    end
    if (step_r[1]) begin
      logic [PHASE_SUM_W-1:0] m;
      m = pf_r >> ({1'b0, k_phase_r} + 5'd8);
      pl_candidate_r <= state_r.pl ? !(m > PHASE_SUM_W'(profile_r.pl_off))
          : m <= PHASE_SUM_W'(profile_r.pl_on);
    end
  end

  // False-lock monitor: taps 3 to 6 in phase with the prompt
  localparam int MON = 4;
  localparam int DOT_W = 2 * TAP_W + 1;
  localparam int MON_LEVEL_W = DOT_W + 7;
  localparam int HALF_W = TAP_W / 2;

  logic signed [        TAP_W-1:0] mon_tap_r     [MON] [2];
  logic        [          MON-1:0] mon_used_r;
  logic signed [   TAP_W+HALF_W:0] mon_low_r     [MON] [2];
  logic signed [ TAP_W+HALF_W-1:0] mon_high_r    [MON] [2];
  logic signed [        DOT_W-1:0] mon_dot_r     [MON];
  logic        [        DOT_W-1:0] mon_level_r   [MON];
  logic        [  MON_LEVEL_W-1:0] ratio_level_r;
  logic        [  MON_LEVEL_W-1:0] skew_level_r;
  logic        [          DOT_W:0] sum_early_r;
  logic        [          DOT_W:0] sum_late_r;
  logic        [          MON-1:0] tap_hit_r;
  logic                            hit_early_r;
  logic                            hit_late_r;
  logic        [      COUNT_W-1:0] flc_early_r;
  logic        [      COUNT_W-1:0] flc_late_r;
  logic        [      COUNT_W-1:0] flc_max_r;
  logic signed [    TAP_OFS_W-1:0] jump_ofs_r;
  logic signed [TAP_OFS_W+BOC_W:0] jump_sc_r;

  function automatic logic [COUNT_W-1:0] count_hit(logic [COUNT_W-1:0] count, logic hit);
    if (hit) begin
      return count == '1 ? count : count + 1'b1;
    end
    return count == '0 ? count : count - 1'b1;
  endfunction

  // Monitor taps in the order very early, very late, side early, side late.
  // Only the side taps are watched in TRACK_DE.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int c = 0; c < 2; c++) begin
        mon_tap_r[0][c] <= prescale(i_very_early[c], i_prescale);
        mon_tap_r[1][c] <= prescale(i_very_late[c], i_prescale);
        mon_tap_r[2][c] <= prescale(i_side_early[c], i_prescale);
        mon_tap_r[3][c] <= prescale(i_side_late[c], i_prescale);
      end
      mon_used_r <= i_ctx.track == TRACK_BJ ? 4'b1111 : 4'b1100;
    end
  end

  always_ff @(posedge i_clk) begin
    // Each product in two halves of the prompt, added with the other
    // component in the next step, because the whole 16 x 16 product missed
    // the clock in the large build
    if (step_r[0]) begin
      for (int j = 0; j < MON; j++) begin
        for (int c = 0; c < 2; c++) begin
          mon_low_r[j][c]  <= mon_tap_r[j][c] * $signed({1'b0, tap_r[c][HALF_W-1:0]});
          mon_high_r[j][c] <= mon_tap_r[j][c] * $signed(tap_r[c][TAP_W-1:HALF_W]);
        end
      end
    end
    if (step_r[1]) begin
      for (int j = 0; j < MON; j++) begin
        mon_dot_r[j] <= (DOT_W'(mon_high_r[j][0]) <<< HALF_W) + DOT_W'(mon_low_r[j][0])
            + (DOT_W'(mon_high_r[j][1]) <<< HALF_W) + DOT_W'(mon_low_r[j][1]);
      end
    end

    if (step_r[2]) begin
      for (int j = 0; j < MON; j++) begin
        if (!mon_used_r[j]) begin
          mon_level_r[j] <= '0;
        end else if (mon_dot_r[j] < 0) begin
          mon_level_r[j] <= -mon_dot_r[j];
        end else begin
          mon_level_r[j] <= mon_dot_r[j];
        end
      end
      ratio_level_r <= MON_LEVEL_W'(sum_p_r) * MON_LEVEL_W'(fl_ratio_r);
      skew_level_r  <= MON_LEVEL_W'(sum_p_r) * MON_LEVEL_W'(fl_skew_r);
    end
    if (step_r[3]) begin
      for (int j = 0; j < MON; j++) begin
        tap_hit_r[j] <= {1'b0, mon_level_r[j], 6'd0} > ratio_level_r;
      end
      sum_early_r <= {1'b0, mon_level_r[0]} + {1'b0, mon_level_r[2]};
      sum_late_r  <= {1'b0, mon_level_r[1]} + {1'b0, mon_level_r[3]};
    end
    if (step_r[4]) begin
      logic [DOT_W:0] skew;
      logic           early_more;
      logic           skew_hit;
      early_more = sum_early_r > sum_late_r;
      skew = early_more ? sum_early_r - sum_late_r : sum_late_r - sum_early_r;
      skew_hit = fl_skew_r != '0 && {skew, 6'd0} > skew_level_r;
      hit_early_r <= tap_hit_r[0] || tap_hit_r[2] || (skew_hit && early_more);
      hit_late_r  <= tap_hit_r[1] || tap_hit_r[3] || (skew_hit && !early_more);
    end
    if (step_r[5]) begin
      flc_early_r <= count_hit(state_r.flc_e, hit_early_r);
      flc_late_r  <= count_hit(state_r.flc_l, hit_late_r);
    end
    if (step_r[6]) begin
      logic signed [TAP_OFS_W-1:0] ofs;
      ofs = flc_late_r > flc_early_r ? ofs_late_r : ofs_early_r;
      flc_max_r <= flc_late_r > flc_early_r ? flc_late_r : flc_early_r;
      if (ofs > 12'sd512) begin
        jump_ofs_r <= 12'sd512;
      end else if (ofs < -12'sd512) begin
        jump_ofs_r <= -12'sd512;
      end else begin
        jump_ofs_r <= ofs;
      end
    end
    if (step_r[7]) begin
      jump_sc_r <= $signed({1'b0, boc_r}) * jump_ofs_r;
    end
  end

  // Values the decisions read after the capture registers have moved on to
  // the next dump
  lock_state_t                       state_d;
  loop_profile_t                     profile_d;
  track_mode_e                       track_d;
  logic                              clear_d;
  logic          [        BOC_W-1:0] boc_d;
  logic                              commit_d;
  logic                              host_step_d;
  logic          [      POWER_W-1:0] sp_d;
  logic          [      POWER_W-1:0] sn_d;
  logic          [  PHASE_SUM_W-1:0] pf_d;
  logic                              pl_candidate_d;
  logic                              hit_early_d;
  logic                              hit_late_d;
  logic          [      COUNT_W-1:0] flc_early_d;
  logic          [      COUNT_W-1:0] flc_late_d;
  logic          [      COUNT_W-1:0] flc_max_d;
  logic signed   [    TAP_OFS_W-1:0] jump_ofs_d;
  logic signed   [TAP_OFS_W+BOC_W:0] jump_sc_d;

  always_ff @(posedge i_clk) begin
    if (step_r[13]) begin
      state_d        <= state_r;
      profile_d      <= profile_r;
      track_d        <= track_r;
      clear_d        <= clear_r;
      boc_d          <= boc_r;
      commit_d       <= commit_r;
      host_step_d    <= host_step_r;
      sp_d           <= sp_r;
      sn_d           <= sn_r;
      pf_d           <= pf_r;
      pl_candidate_d <= pl_candidate_r;
      hit_early_d    <= hit_early_r;
      hit_late_d     <= hit_late_r;
      flc_early_d    <= flc_early_r;
      flc_late_d     <= flc_late_r;
      flc_max_d      <= flc_max_r;
      jump_ofs_d     <= jump_ofs_r;
      jump_sc_d      <= jump_sc_r;
    end
  end

  // Bit and symbol synchronization
  logic      pl_now;
  sync_out_t sync;

  assign pl_now = !i_fll && pl_candidate_d;

  grd_loop_sync u_sync (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_state     (i_state),
      .i_word2     (i_word2),
      .i_sym_count (i_word3[15:8]),
      .i_flags     (i_flags),
      .i_epoch     (i_epoch),
      .i_ovl_idx   (i_ovl_idx),
      .i_sign      (i_prompt[0][ACC_W-1]),
      .i_ovl_en    (i_ovl_en),
      .i_ovl_len   (i_ovl_len),
      .i_ovl_offset(i_ovl_offset),
      .i_decide    (i_decide),
      .i_pl        (pl_now),
      .o_sync      (sync)
  );

  // Code and subcarrier agreement of the double estimator. The difference
  // holds from the double estimator's result until the next dump's, so the
  // compare is registered a cycle ahead of the decision.
  logic agree_r;

  always_ff @(posedge i_clk) begin
    agree_r <= $signed(i_diff) > -16'sd4096 && $signed(i_diff) < 16'sd4096;
  end

  // Decisions after the filters
  lock_out_t out_r;

  always_ff @(posedge i_clk) begin
    if (i_decide) begin
      lock_state_t               next;
      logic        [        8:0] half_thr;
      logic        [        8:0] half_bj;
      logic        [COUNT_W-1:0] bj_max;
      logic                      pl;
      logic                      detect;
      logic                      suspect;
      logic                      fail;
      logic                      win;
      logic                      side_on;
      logic                      side_detect;
      logic                      side_suspect;
      logic                      side_win;
      logic                      rejump;
      logic                      clear;
      logic                      forced;
      logic                      watched;
      logic                      av_set;

      next = state_d;
      next.sp = sp_d;
      next.sn = sn_d;
      next.pf = pf_d;
      next.cl = cl_r;
      next.lc = lc_r;
      pl = pl_now;
      next.pl = pl;

      // False-lock monitor
      half_thr = ({1'b0, profile_d.fl_thr} + 9'd1) >> 1;
      half_bj = ({1'b0, profile_d.bj_thr} + 9'd1) >> 1;
      bj_max = i_bj_early > i_bj_late ? i_bj_early : i_bj_late;
      detect = 1'b0;
      suspect = 1'b0;
      win = 1'b1;
      next.flc_e = '0;
      next.flc_l = '0;
      side_on = profile_d.fl_thr != '0;
      side_detect = side_on && flc_max_d >= profile_d.fl_thr && !commit_d && !i_correction
          && !i_jump;
      side_suspect = side_on && 9'(flc_max_d) >= half_thr;
      // Only a dump with code lock wins, because the in-phase ratios of a
      // weak prompt are mostly noise.
      side_win = !(hit_early_d || hit_late_d) && cl_r;
      if (track_d == TRACK_DE) begin
        next.flc_e = flc_early_d;
        next.flc_l = flc_late_d;
        detect     = side_detect;
        suspect    = side_suspect;
        win        = side_win && agree_r;
      end else if (track_d == TRACK_BJ) begin
        next.flc_e = flc_early_d;
        next.flc_l = flc_late_d;
        detect     = i_jump || side_detect;
        suspect    = i_jump || side_suspect || (profile_d.bj_thr != '0 && 9'(bj_max) >= half_bj);
        win        = side_win;
      end

      // Re-jump or stop
      fail   = detect && profile_d.rj_limit != '0 && state_d.rj >= profile_d.rj_limit;
      rejump = detect && !fail;
      forced = rejump && side_detect;
      if (rejump) begin
        next.rj    = state_d.rj == '1 ? state_d.rj : state_d.rj + 1'b1;
        next.flc_e = '0;
        next.flc_l = '0;
      end

      // Ambiguity, confirmed only by dumps that the prompt wins. A host code or
      // subcarrier step inside the integration can move the lock by whole
      // sub-chips, so it clears the flag as a jump does.
      clear   = clear_d || host_step_d || i_jump || i_correction || rejump || suspect;
      av_set  = 1'b0;
      watched = track_d == TRACK_CONV ? boc_d == '0 : side_on;
      if (!watched || clear) begin
        next.av = 1'b0;
        next.ac = '0;
      end else begin
        if (win) begin
          next.ac = state_d.ac == '1 ? state_d.ac : state_d.ac + 1'b1;
        end else begin
          next.ac = state_d.ac == '0 ? state_d.ac : state_d.ac - 1'b1;
        end
        next.av = state_d.av || next.ac >= {profile_d.confirm, 2'b00};
        av_set  = next.av && !state_d.av;
      end
      if (av_set) begin
        next.rj = '0;
      end

      // Bit and symbol synchronization
      if (sync.hist_we) begin
        next.hist[sync.hist_index] = sync.hist_value;
      end
      if (sync.bs_set) begin
        next.bs = 1'b1;
        next.br = sync.br;
      end
      next.ss = sync.ss;
      next.sq = sync.sq;
      next.mf = sync.mf;
      next.ms = sync.ms;
      next.so = sync.so;
      next.sl = sync.slip;
      next.pv = sync.pv;
      next.ps = sync.ps;
      next.pe = sync.pe;
      next.po = sync.po;

      // Results
      out_r.state <= next;
      out_r.word0 <= {
        sync.slip, next.ss, next.so, next.bs, suspect, next.av, 1'b0, next.cl, pl, cn0_r
      };
      out_r.slip <= sync.slip;
      out_r.stop <= fail || loss_r;
      out_r.loss <= loss_r;
      out_r.fail <= fail;
      out_r.rejump <= forced;
      out_r.code_step <= 64'($signed(jump_ofs_d)) <<< 40;
      out_r.sc_step <= track_d == TRACK_DE ? 64'($signed(jump_sc_d)) <<< 40 : '0;
      out_r.status <= {
        2'd0,
        sync.slip,
        next.ss,
        rejump,
        fail,
        loss_r,
        next.rj,
        5'd0,
        next.bs,
        suspect,
        next.av,
        1'b0,
        next.cl,
        pl,
        cn0_r
      };
      out_r.sync <= {next.mf, next.so, next.ss, next.bs, next.br};
      out_r.beat <= {
        2'd0,
        next.br,
        lg_d_r,
        lg_n_r,
        next.flc_l,
        1'b0,
        forced,
        win,
        clear,
        rejump,
        detect,
        loss_r,
        fail || loss_r,
        3'd0,
        next.ms,
        next.mf,
        next.ac,
        next.lc,
        next.rj,
        next.flc_e,
        next.pf
      };
    end
  end

  assign o_lock = out_r;

  // Fields read elsewhere in the loop engine, and the stored rest of CFG_LOOP3
  logic unused_inputs;
  assign unused_inputs = ^{
    i_ctx.word0,
    i_ctx.word1,
    i_ctx.commit,
    i_ctx.wide,
    i_ctx.ofs_very_early,
    i_ctx.ofs_very_late,
    i_word3[31:24],
    i_angle[31],
    i_angle[14:0],
    step_r[STEPS-1],
    norm_d[POWER_W-1],
    norm_d[54:0],
    norm_n[POWER_W-1],
    norm_n[54:0],
    profile_d,
    word2_r.reserved2,
    word2_r.bit_count,
    word2_r.bit_len
  };

  // Schedule checks
  // verilog_format: off
  a_decide_after_estimates: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> ##[14:STEPS+10] i_decide)
    else $error("%m: lock decisions made before the C/N0 estimate was ready");

  a_bj_rejump_slaved: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_decide) && out_r.rejump && track_d == TRACK_BJ |-> out_r.sc_step == '0)
    else $error("%m: forced re-jump in bump-jumping mode stepped the slaved subcarrier");

  a_forced_rejump_source: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_decide) && out_r.rejump |-> track_d != TRACK_CONV && !$past(i_jump)
        && !$past(i_correction) && !commit_d && profile_d.fl_thr != '0)
    else $error("%m: forced re-jump without the side taps' evidence");

  a_host_step_clears: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_decide) && host_step_d |-> !out_r.state.av && out_r.state.ac == '0)
    else $error("%m: ambiguity kept over a host code or subcarrier step");

  a_ambiguity_watched: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_decide) && out_r.state.av |-> (track_d == TRACK_CONV ? boc_d == '0
        : profile_d.fl_thr != '0))
    else $error("%m: ambiguity confirmed without the side-tap monitor");

  a_de_win_agrees: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_decide) && track_d == TRACK_DE && out_r.beat[BEAT_WIN] |->
        $signed($past(i_diff)) > -16'sd4096 && $signed($past(i_diff)) < 16'sd4096)
    else $error("%m: double-estimator dump won with code and subcarrier a quarter sub-chip apart");

  a_diff_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide |-> $stable(i_diff))
    else $error("%m: code and subcarrier difference changed in the cycle before the decision");

  a_bj_win_both_sides: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_decide) && out_r.beat[BEAT_WIN] && track_d != TRACK_CONV |->
        !hit_early_d && !hit_late_d && out_r.state.cl)
    else $error("%m: dump won with a hit on one side of the monitor or without code lock");

  a_skew_off: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r[5] && fl_skew_r == '0 |-> hit_early_r == (tap_hit_r[0] || tap_hit_r[2])
        && hit_late_r == (tap_hit_r[1] || tap_hit_r[3]))
    else $error("%m: side comparison made with FL_SKEW of 0");

  a_side_counters_in_boc_modes: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_decide) && track_d == TRACK_CONV |-> out_r.state.flc_e == '0 && out_r.state.flc_l == '0)
    else $error("%m: side-tap counters kept in the conventional mode");
  // verilog_format: on

endmodule
