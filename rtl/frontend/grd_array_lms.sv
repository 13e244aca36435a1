// Weights, input power estimate and the delayed LMS update of the beams
//
// Each round's reduced element samples, its power exponent and every beam's
// reduced output are kept in a history of four rounds. When round m is taken,
// the update of round m - 2 runs for each beam in that beam's issue cycle:
// products, sums, the normalizing shift and the weight add, one stage each.
// It lands before the beam's next issue, so the update of round n is first
// used by round n + 3 however far apart the rounds are.
module grd_array_lms
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [PWR_SHIFT_W-1:0] i_pwr_shift,

    // Round taken, the cycle after its transfer
    input logic                                    i_round,
    input logic        [HIST_SLOT_W-1:0]           i_round_slot,
    input logic                                    i_round_erased,
    input logic                                    i_round_snap,
    input logic signed [  NUM_PORTS-1:0][XA_W-1:0] i_xa_i,
    input logic signed [  NUM_PORTS-1:0][XA_W-1:0] i_xa_q,

    // Reduced beam outputs
    input logic                          i_ya_valid,
    input logic        [     PORT_W-1:0] i_ya_beam,
    input logic        [HIST_SLOT_W-1:0] i_ya_slot,
    input logic signed [       YA_W-1:0] i_ya_re,
    input logic signed [       YA_W-1:0] i_ya_im,

    // Update of one beam from the history slot of round m - 2
    input logic                   i_issue,
    input logic [     PORT_W-1:0] i_issue_beam,
    input logic [HIST_SLOT_W-1:0] i_issue_slot,
    input logic                   i_pre,
    input logic [     PORT_W-1:0] i_pre_beam,
    input logic [HIST_SLOT_W-1:0] i_pre_slot,
    input logic                   i_issue_en,

    // Live settings and commits
    input beam_cfg_t [NUM_PORTS-1:0]                i_cfg,
    input logic      [NUM_PORTS-1:0]                i_commit,
    input weight_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] i_commit_weight,
    input beam_cfg_t [NUM_PORTS-1:0]                i_commit_cfg,

    output weight_t [NUM_PORTS-1:0] o_weight,
    output logic    [NUM_PORTS-1:0] o_sat,

    // Power average and exponent as a snapshot round left them
    output logic                 o_snap_valid,
    output logic [    PWR_W-1:0] o_snap_power,
    output logic [PWR_EXP_W-1:0] o_snap_exp
);

  localparam int BEAM_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;
  localparam int SQUARE_W = 2 * XA_W - 1;
  localparam int PROD_W = XA_W + YA_W;
  localparam int NORM_SHIFT_W = 6;
  localparam int SHIFT_BIAS = 8;
  localparam int WIDE_W = UPDATE_W + 32;
  localparam int EXP_BIAS = 24;

  // Live weights and their next values
  weight_acc_t [  NUM_PORTS-1:0][NUM_PORTS-1:0] weight_r;
  weight_acc_t [  NUM_PORTS-1:0][NUM_PORTS-1:0] weight_nxt;

  // History of the last four rounds
  logic signed [       XA_W-1:0]                hist_xa_i_r  [HIST_SLOTS][NUM_PORTS];
  logic signed [       XA_W-1:0]                hist_xa_q_r  [HIST_SLOTS][NUM_PORTS];
  logic        [ HIST_SLOTS-1:0][PWR_EXP_W-1:0] hist_exp_r;
  logic signed [       YA_W-1:0]                hist_ya_re_r [HIST_SLOTS][NUM_PORTS];
  logic signed [       YA_W-1:0]                hist_ya_im_r [HIST_SLOTS][NUM_PORTS];

  // Power estimate
  logic                                         sq_valid_r;
  logic                                         sq_erased_r;
  logic                                         sq_snap_r;
  logic        [HIST_SLOT_W-1:0]                sq_slot_r;
  logic        [  NUM_PORTS-1:0][ SQUARE_W-1:0] sq_i_r;
  logic        [  NUM_PORTS-1:0][ SQUARE_W-1:0] sq_q_r;
  logic                                         pw_valid_r;
  logic                                         pw_erased_r;
  logic                                         pw_snap_r;
  logic        [HIST_SLOT_W-1:0]                pw_slot_r;
  logic        [POWER_SUM_W-1:0]                pw_r;
  logic                                         dec_valid_r;
  logic                                         dec_erased_r;
  logic                                         dec_snap_r;
  logic        [HIST_SLOT_W-1:0]                dec_slot_r;
  logic        [POWER_SUM_W-1:0]                dec_pw_r;
  logic        [      PWR_W-1:0]                decay_r;
  logic                                         avg_valid_r;
  logic                                         avg_erased_r;
  logic                                         avg_snap_r;
  logic        [HIST_SLOT_W-1:0]                avg_slot_r;
  logic        [POWER_SUM_W-1:0]                avg_pw_r;
  logic                                         est_valid_r;
  logic                                         est_erased_r;
  logic                                         est_snap_r;
  logic        [HIST_SLOT_W-1:0]                est_slot_r;
  logic        [POWER_SUM_W-1:0]                est_pw_r;
  logic        [      PWR_W-1:0]                scaled_r;
  logic        [      PWR_W-1:0]                avg_r;
  logic        [  PWR_EXP_W-1:0]                exp_r;
  logic                                         exp_snap_r;

  function automatic logic [PWR_EXP_W-1:0] bitlen(logic [PWR_W-1:0] value);
    logic [PWR_EXP_W-1:0] length;
    length = '0;
    for (int b = 0; b < PWR_W; b++) begin
      if (value[b]) begin
        length = PWR_EXP_W'(b + 1);
      end
    end
    return length;
  endfunction

  localparam logic signed [WIDE_W-1:0] ACC_MAX = WIDE_W'((64'sd1 <<< (WEIGHT_ACC_W - 1)) - 64'sd1);
  localparam logic signed [WIDE_W-1:0] ACC_MIN = -WIDE_W'(64'sd1 <<< (WEIGHT_ACC_W - 1));

  function automatic logic signed [WEIGHT_ACC_W-1:0] sat_acc(logic signed [WIDE_W-1:0] value);
    if (value > ACC_MAX) begin
      return ACC_MAX[WEIGHT_ACC_W-1:0];
    end else if (value < ACC_MIN) begin
      return ACC_MIN[WEIGHT_ACC_W-1:0];
    end else begin
      return value[WEIGHT_ACC_W-1:0];
    end
  endfunction

  // Element powers of the round
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r  <= 1'b0;
      pw_valid_r  <= 1'b0;
      dec_valid_r <= 1'b0;
      avg_valid_r <= 1'b0;
      est_valid_r <= 1'b0;
      exp_snap_r  <= 1'b0;
    end else begin
      sq_valid_r  <= i_round;
      pw_valid_r  <= sq_valid_r;
      dec_valid_r <= pw_valid_r;
      avg_valid_r <= dec_valid_r;
      est_valid_r <= avg_valid_r;
      exp_snap_r  <= est_valid_r && est_snap_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sq_erased_r  <= i_round_erased;
    sq_snap_r    <= i_round_snap;
    sq_slot_r    <= i_round_slot;
    pw_erased_r  <= sq_erased_r;
    pw_snap_r    <= sq_snap_r;
    pw_slot_r    <= sq_slot_r;
    dec_erased_r <= pw_erased_r;
    dec_snap_r   <= pw_snap_r;
    dec_slot_r   <= pw_slot_r;
    dec_pw_r     <= pw_r;
    avg_erased_r <= dec_erased_r;
    avg_snap_r   <= dec_snap_r;
    avg_slot_r   <= dec_slot_r;
    avg_pw_r     <= dec_pw_r;
    est_erased_r <= avg_erased_r;
    est_snap_r   <= avg_snap_r;
    est_slot_r   <= avg_slot_r;
    est_pw_r     <= avg_pw_r;
    for (int k = 0; k < NUM_PORTS; k++) begin
      sq_i_r[k] <= SQUARE_W'($signed(i_xa_i[k]) * $signed(i_xa_i[k]));
      sq_q_r[k] <= SQUARE_W'($signed(i_xa_q[k]) * $signed(i_xa_q[k]));
    end
  end

  always_ff @(posedge i_clk) begin
    logic [POWER_SUM_W-1:0] total;
    total = '0;
    for (int k = 0; k < NUM_PORTS; k++) begin
      total = total + POWER_SUM_W'(sq_i_r[k]) + POWER_SUM_W'(sq_q_r[k]);
    end
    pw_r <= total;
  end

  // Leaky average, then the exponent of the larger of it and the round's sum.
  // Each shift takes a stage of its own before its add or compare, which the
  // four cycles between rounds leave room for.
  logic [PWR_W-1:0] estimate;
  assign estimate = scaled_r > PWR_W'(est_pw_r) ? scaled_r : PWR_W'(est_pw_r);

  always_ff @(posedge i_clk) begin
    decay_r  <= avg_r >> i_pwr_shift;
    scaled_r <= avg_r >> i_pwr_shift;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avg_r <= '0;
      exp_r <= '0;
    end else begin
      if (dec_valid_r && !dec_erased_r) begin
        avg_r <= avg_r - decay_r + PWR_W'(dec_pw_r);
      end
      if (est_valid_r && !est_erased_r) begin
        exp_r <= bitlen(estimate);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (est_valid_r && !est_erased_r) begin
      hist_exp_r[est_slot_r] <= bitlen(estimate);
    end
  end

  assign o_snap_valid = exp_snap_r;
  assign o_snap_power = avg_r;
  assign o_snap_exp   = exp_r;

  // History of samples and beams
  always_ff @(posedge i_clk) begin
    if (i_round) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        hist_xa_i_r[i_round_slot][k] <= i_xa_i[k];
        hist_xa_q_r[i_round_slot][k] <= i_xa_q[k];
      end
    end
    if (i_ya_valid) begin
      hist_ya_re_r[i_ya_slot][i_ya_beam[BEAM_W-1:0]] <= i_ya_re;
      hist_ya_im_r[i_ya_slot][i_ya_beam[BEAM_W-1:0]] <= i_ya_im;
    end
  end

  // Update stages
  logic                           u0_valid_r;
  logic        [      PORT_W-1:0] u0_beam_r;
  logic        [      PORT_W-1:0] u0_ref_r;
  logic        [NORM_SHIFT_W-1:0] u0_shift_r;
  logic signed [      PROD_W-1:0] u0_rr_r     [NUM_PORTS];
  logic signed [      PROD_W-1:0] u0_qi_r     [NUM_PORTS];
  logic signed [      PROD_W-1:0] u0_qr_r     [NUM_PORTS];
  logic signed [      PROD_W-1:0] u0_ii_r     [NUM_PORTS];

  logic                           u1_valid_r;
  logic        [      PORT_W-1:0] u1_beam_r;
  logic        [      PORT_W-1:0] u1_ref_r;
  logic        [NORM_SHIFT_W-1:0] u1_shift_r;
  logic signed [    UPDATE_W-1:0] u1_re_r     [NUM_PORTS];
  logic signed [    UPDATE_W-1:0] u1_im_r     [NUM_PORTS];

  logic                           u2_valid_r;
  logic        [      PORT_W-1:0] u2_beam_r;
  logic        [      PORT_W-1:0] u2_ref_r;
  logic signed [WEIGHT_ACC_W-1:0] u2_re_r     [NUM_PORTS];
  logic signed [WEIGHT_ACC_W-1:0] u2_im_r     [NUM_PORTS];
  logic                           u2_sat_r;

  beam_cfg_t                      issue_cfg;
  logic                           issue_adapt;
  logic signed [        YA_W-1:0] issue_ya_re;
  logic signed [        YA_W-1:0] issue_ya_im;

  assign issue_cfg   = i_cfg[i_issue_beam[BEAM_W-1:0]];
  assign issue_adapt = i_issue && i_issue_en && issue_cfg.mode == BEAM_ADAPTIVE;
  // The history operands are picked in the cycle before the issue, which
  // takes the slot and beam select off the multipliers' path. The history of
  // round m - 2 is complete by then, and the weights and settings, which a
  // commit can change at the issue, are still read at the issue.
  logic signed [     XA_W-1:0] pre_xa_i_r  [NUM_PORTS];
  logic signed [     XA_W-1:0] pre_xa_q_r  [NUM_PORTS];
  logic        [PWR_EXP_W-1:0] pre_exp_r;
  logic signed [     YA_W-1:0] pre_ya_re_r;
  logic signed [     YA_W-1:0] pre_ya_im_r;

  always_ff @(posedge i_clk) begin
    if (i_pre) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        pre_xa_i_r[k] <= hist_xa_i_r[i_pre_slot][k];
        pre_xa_q_r[k] <= hist_xa_q_r[i_pre_slot][k];
      end
      pre_exp_r   <= hist_exp_r[i_pre_slot];
      pre_ya_re_r <= hist_ya_re_r[i_pre_slot][i_pre_beam[BEAM_W-1:0]];
      pre_ya_im_r <= hist_ya_im_r[i_pre_slot][i_pre_beam[BEAM_W-1:0]];
    end
  end

  assign issue_ya_re = pre_ya_re_r;
  assign issue_ya_im = pre_ya_im_r;

  logic unused_cfg;
  assign unused_cfg = ^{issue_cfg.keep, issue_cfg.gain_auto, issue_cfg.gain};

  // A commit of a beam drops its updates in flight. An update in its last
  // stage at the commit is one that lands before the commit round, so it
  // still lands unless the commit replaces the weights, and its clamps are
  // flagged either way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u0_valid_r <= 1'b0;
      u1_valid_r <= 1'b0;
      u2_valid_r <= 1'b0;
    end else begin
      u0_valid_r <= issue_adapt && !i_commit[i_issue_beam[BEAM_W-1:0]];
      u1_valid_r <= u0_valid_r && !i_commit[u0_beam_r[BEAM_W-1:0]];
      u2_valid_r <= u1_valid_r && !i_commit[u1_beam_r[BEAM_W-1:0]];
    end
  end

  // Products x conj(y)
  always_ff @(posedge i_clk) begin
    u0_beam_r <= i_issue_beam;
    u0_ref_r <= issue_cfg.ref_elem;
    u0_shift_r <= NORM_SHIFT_W'(EXP_BIAS + SHIFT_BIAS) - NORM_SHIFT_W'(issue_cfg.step)
        - NORM_SHIFT_W'(pre_exp_r);
    for (int k = 0; k < NUM_PORTS; k++) begin
      u0_rr_r[k] <= pre_xa_i_r[k] * issue_ya_re;
      u0_qi_r[k] <= pre_xa_q_r[k] * issue_ya_im;
      u0_qr_r[k] <= pre_xa_q_r[k] * issue_ya_re;
      u0_ii_r[k] <= pre_xa_i_r[k] * issue_ya_im;
    end
  end

  always_ff @(posedge i_clk) begin
    u1_beam_r  <= u0_beam_r;
    u1_ref_r   <= u0_ref_r;
    u1_shift_r <= u0_shift_r;
    for (int k = 0; k < NUM_PORTS; k++) begin
      u1_re_r[k] <= UPDATE_W'(u0_rr_r[k]) + UPDATE_W'(u0_qi_r[k]);
      u1_im_r[k] <= UPDATE_W'(u0_qr_r[k]) - UPDATE_W'(u0_ii_r[k]);
    end
  end

  // Normalizing shift by 24 - STEP - E, taken as a left shift by that plus 8
  // and a floor of the 8 extra bits
  logic signed [   WIDE_W-1:0] wide_re  [NUM_PORTS];
  logic signed [   WIDE_W-1:0] wide_im  [NUM_PORTS];
  logic        [NUM_PORTS-1:0] step_sat;

  for (genvar k = 0; k < NUM_PORTS; k++) begin : g_step
    assign wide_re[k] = (WIDE_W'(u1_re_r[k]) <<< u1_shift_r) >>> SHIFT_BIAS;
    assign wide_im[k] = (WIDE_W'(u1_im_r[k]) <<< u1_shift_r) >>> SHIFT_BIAS;
    assign step_sat[k] = u1_ref_r != PORT_W'(k) && (WIDE_W'(sat_acc(
        wide_re[k]
    )) != wide_re[k] || WIDE_W'(sat_acc(
        wide_im[k]
    )) != wide_im[k]);
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_PORTS; k++) begin
      u2_re_r[k] <= sat_acc(wide_re[k]);
      u2_im_r[k] <= sat_acc(wide_im[k]);
    end
    u2_beam_r <= u1_beam_r;
    u2_ref_r  <= u1_ref_r;
    u2_sat_r  <= |step_sat;
  end

  // Weight add, or the commit. The difference takes one bit more than a
  // weight, and a sign disagreement between its top two bits is a clamp.
  localparam int NEXT_W = WEIGHT_ACC_W + 1;

  function automatic logic signed [WEIGHT_ACC_W-1:0] clamp_next(logic signed [NEXT_W-1:0] value);
    if (value[NEXT_W-1] != value[NEXT_W-2]) begin
      return {value[NEXT_W-1], {(WEIGHT_ACC_W - 1) {!value[NEXT_W-1]}}};
    end else begin
      return value[WEIGHT_ACC_W-1:0];
    end
  endfunction

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] element_sat_r;
  logic [NUM_PORTS-1:0]                step_sat_r;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_beam
    for (genvar k = 0; k < NUM_PORTS; k++) begin : g_element
      logic signed [NEXT_W-1:0] next_re;
      logic signed [NEXT_W-1:0] next_im;
      logic                     take;
      logic                     replace;

      assign next_re = NEXT_W'(weight_r[j][k].re) - NEXT_W'(u2_re_r[k]);
      assign next_im = NEXT_W'(weight_r[j][k].im) - NEXT_W'(u2_im_r[k]);
      assign take    = u2_valid_r && u2_beam_r == PORT_W'(j) && u2_ref_r != PORT_W'(k);
      assign replace = i_commit[j] && !i_commit_cfg[j].keep;

      always_comb begin
        weight_nxt[j][k] = weight_r[j][k];
        if (replace) begin
          weight_nxt[j][k].re = {i_commit_weight[j][k].re, {WEIGHT_LOW_W{1'b0}}};
          weight_nxt[j][k].im = {i_commit_weight[j][k].im, {WEIGHT_LOW_W{1'b0}}};
        end else if (take) begin
          weight_nxt[j][k].re = clamp_next(next_re);
          weight_nxt[j][k].im = clamp_next(next_im);
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          weight_r[j][k].re <= j == k ? WEIGHT_ACC_W'(1 << WEIGHT_ACC_FRAC) : '0;
          weight_r[j][k].im <= '0;
        end else begin
          weight_r[j][k] <= weight_nxt[j][k];
        end
      end

      // Clamp flags are gathered over the elements a cycle later
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          element_sat_r[j][k] <= 1'b0;
        end else begin
          element_sat_r[j][k] <= take
              && (next_re[NEXT_W-1] != next_re[NEXT_W-2] || next_im[NEXT_W-1] != next_im[NEXT_W-2]);
        end
      end

    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_sat_r <= '0;
      o_sat      <= '0;
    end else begin
      for (int j = 0; j < NUM_PORTS; j++) begin
        step_sat_r[j] <= u2_valid_r && u2_sat_r && u2_beam_r == PORT_W'(j);
        o_sat[j] <= step_sat_r[j] || |element_sat_r[j];
      end
    end
  end

  // Weights of the next issued beam, picked from the next weight values in
  // the cycle before its issue, so that a commit or update written in that
  // cycle is in them
  always_ff @(posedge i_clk) begin
    if (i_pre) begin
      for (int k = 0; k < NUM_PORTS; k++) begin
        o_weight[k].re <= weight_nxt[i_pre_beam[BEAM_W-1:0]][k].re[WEIGHT_ACC_W-1-:WEIGHT_W];
        o_weight[k].im <= weight_nxt[i_pre_beam[BEAM_W-1:0]][k].im[WEIGHT_ACC_W-1-:WEIGHT_W];
      end
    end
  end

  // Beam numbers are wider than the beam count in the small build
  logic unused_beam;
  assign unused_beam = ^{i_ya_beam, i_issue_beam, u0_beam_r, u1_beam_r};

  // Update checks
  // verilog_format: off
  a_issue_beam_present: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> 32'(i_issue_beam) < NUM_PORTS)
    else $error("%m: update of an absent beam");
  a_pre_then_issue: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pre |=> i_issue && i_issue_beam == $past(i_pre_beam) && i_issue_slot == $past(i_pre_slot))
    else $error("%m: issue without its operand pick");
  a_round_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_round |-> !sq_valid_r && !pw_valid_r && !dec_valid_r)
    else $error("%m: rounds closer than four cycles");
  a_shift_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u0_valid_r |-> u0_shift_r <= NORM_SHIFT_W'(EXP_BIAS + SHIFT_BIAS))
    else $error("%m: normalizing shift out of range");
  a_power_sum_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pw_valid_r |-> pw_r <= POWER_SUM_W'(NUM_PORTS * 2 * 120 * 120))
    else $error("%m: round power past its bound");
  // verilog_format: on

endmodule
