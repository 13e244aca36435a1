// Adaptive complex notch filter, shared by the ports in the four-slot round robin
//
// Each port keeps its own tone estimate, frequency and coefficients. A sample
// reads the estimate and coefficient in stage 0 and writes the new estimate in
// stage 3, so the filter recursion closes within the port's four-cycle slot
// period. The frequency is updated in stage 4 and turned into a coefficient by
// stage 8, which reaches stage 0 three samples later through two hand-over
// registers. The output leaves three cycles after the input.
module grd_notch
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int X_W = DC_W + 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_valid,
    input  logic        [   PORT_W-1:0]                     i_port,
    input  logic                                            i_erased,
    input  logic                                            i_realign,
    input  logic                                            i_up,
    input  logic signed [      X_W-1:0]                     i_x_i,
    input  logic signed [      X_W-1:0]                     i_x_q,
    input  logic        [NUM_PORTS-1:0]                     i_en,
    input  logic        [NUM_PORTS-1:0][NOTCH_RADIUS_W-1:0] i_radius,
    input  logic        [NUM_PORTS-1:0][  NOTCH_STEP_W-1:0] i_step,
    input  logic        [NUM_PORTS-1:0][  NOTCH_FREQ_W-1:0] i_start,
    output logic signed [      X_W-1:0]                     o_e_i,
    output logic signed [      X_W-1:0]                     o_e_q,
    output logic        [NUM_PORTS-1:0][  NOTCH_FREQ_W-1:0] o_freq
);

  localparam int COEF_W = 16;
  localparam int TURN_W = 18;
  localparam int COEF_SHIFT = COEF_W - 1;
  localparam int T_W = 22;
  localparam int P_SHIFT = 20;
  localparam int P_W = 17;
  localparam int PF_W = COEF_W + T_W + 1;
  localparam int TONE_LOW_W = 11;
  localparam int TONE_HIGH_W = T_W - TONE_LOW_W;
  localparam int HIGH_PROD_W = COEF_W + TONE_HIGH_W;
  localparam int LOW_PROD_W = COEF_W + TONE_LOW_W + 1;
  localparam int V_W = 50;
  localparam int GRAD_PROD_W = X_W + P_W;
  localparam int GRAD_W = GRAD_PROD_W + 1;
  localparam int FREQ_SUM_W = GRAD_W + 1;
  localparam int WARM_W = 2;
  localparam int WARMUP_SAMPLES = 3;
  localparam int RADIUS_MAX = 12;
  localparam int VA_W = V_W + RADIUS_MAX;
  localparam int VA_SHIFT = COEF_SHIFT + RADIUS_MAX;
  localparam logic signed [X_W:0] E_MAX = (X_W + 1)'(32767);
  localparam logic signed [FREQ_SUM_W-1:0] FREQ_MAX = FREQ_SUM_W'(7 << 20);

  // Ports padded to the four slots
  logic        [     TDM_SLOTS-1:0]                     en;
  logic        [     TDM_SLOTS-1:0][  NOTCH_FREQ_W-1:0] start;
  logic        [     TDM_SLOTS-1:0][NOTCH_RADIUS_W-1:0] radius;
  logic        [     TDM_SLOTS-1:0][  NOTCH_STEP_W-1:0] step;
  logic signed [           T_W-1:0]                     tone_i_nxt         [TDM_SLOTS];
  logic signed [           T_W-1:0]                     tone_q_nxt         [TDM_SLOTS];
  logic        [        WARM_W-1:0]                     warm               [TDM_SLOTS];
  logic signed [        COEF_W-1:0]                     use_cos_nxt        [TDM_SLOTS];
  logic signed [        COEF_W-1:0]                     use_sin_nxt        [TDM_SLOTS];

  // State of the port whose slot reaches stage 0 next cycle
  logic        [        PORT_W-1:0]                     next_port;
  logic signed [   TONE_HIGH_W-1:0]                     next_tone_i_high_r;
  logic signed [   TONE_HIGH_W-1:0]                     next_tone_q_high_r;
  logic signed [      TONE_LOW_W:0]                     next_tone_i_low_r;
  logic signed [      TONE_LOW_W:0]                     next_tone_q_low_r;
  logic signed [  NOTCH_FREQ_W-1:0]                     next_freq_r;
  logic signed [  NOTCH_FREQ_W-1:0]                     freq_nxt           [TDM_SLOTS];
  logic signed [  NOTCH_FREQ_W-1:0]                     freq_held          [TDM_SLOTS];
  logic signed [        COEF_W-1:0]                     next_cos_r;
  logic signed [        COEF_W-1:0]                     next_sin_r;

  // Stage 0
  logic                                                 s0_active;
  logic                                                 s0_proc;
  logic                                                 s0_filter;
  logic                                                 s0_reset;
  logic        [        WARM_W-1:0]                     s0_warm;
  logic        [        WARM_W-1:0]                     s0_warm_nxt;

  // Pipeline registers
  logic        [        PORT_W-1:0]                     s1_port_r;
  logic                                                 s1_proc_r;
  logic                                                 s1_filter_r;
  logic                                                 s1_reset_r;
  logic        [NOTCH_RADIUS_W-1:0]                     s1_align_r;
  logic        [  NOTCH_STEP_W-1:0]                     s1_step_r;
  logic signed [           X_W-1:0]                     s1_x_i_r;
  logic signed [           X_W-1:0]                     s1_x_q_r;
  logic signed [   HIGH_PROD_W-1:0]                     s1_cos_high_i_r;
  logic signed [   HIGH_PROD_W-1:0]                     s1_cos_high_q_r;
  logic signed [   HIGH_PROD_W-1:0]                     s1_sin_high_i_r;
  logic signed [   HIGH_PROD_W-1:0]                     s1_sin_high_q_r;
  logic signed [    LOW_PROD_W-1:0]                     s1_cos_low_i_r;
  logic signed [    LOW_PROD_W-1:0]                     s1_cos_low_q_r;
  logic signed [    LOW_PROD_W-1:0]                     s1_sin_low_i_r;
  logic signed [    LOW_PROD_W-1:0]                     s1_sin_low_q_r;

  logic        [        PORT_W-1:0]                     s2_port_r;
  logic                                                 s2_proc_r;
  logic                                                 s2_filter_r;
  logic                                                 s2_reset_r;
  logic        [  NOTCH_STEP_W-1:0]                     s2_step_r;
  logic signed [           X_W-1:0]                     s2_x_i_r;
  logic signed [           X_W-1:0]                     s2_x_q_r;
  logic signed [          PF_W-1:0]                     s2_pf_i_r;
  logic signed [          PF_W-1:0]                     s2_pf_q_r;
  logic signed [          VA_W-1:0]                     s2_pf_scaled_i_r;
  logic signed [          VA_W-1:0]                     s2_pf_scaled_q_r;
  logic signed [          VA_W-1:0]                     s2_x_scaled_i_r;
  logic signed [          VA_W-1:0]                     s2_x_scaled_q_r;

  logic        [        PORT_W-1:0]                     s3_port_r;
  logic                                                 s3_proc_r;
  logic                                                 s3_filter_r;
  logic                                                 s3_reset_r;
  logic        [  NOTCH_STEP_W-1:0]                     s3_step_r;
  logic signed [           X_W-1:0]                     s3_e_i_r;
  logic signed [           X_W-1:0]                     s3_e_q_r;
  logic signed [          VA_W-1:0]                     s3_v_i_r;
  logic signed [          VA_W-1:0]                     s3_v_q_r;
  logic signed [   GRAD_PROD_W-1:0]                     s3_grad_q_r;
  logic signed [   GRAD_PROD_W-1:0]                     s3_grad_i_r;

  logic        [        PORT_W-1:0]                     s4_port_r;
  logic                                                 s4_proc_r;
  logic                                                 s4_filter_r;
  logic                                                 s4_reset_r;
  logic signed [        GRAD_W-1:0]                     s4_delta_r;
  logic                                                 s4_round_r;
  logic                                                 s3_round;

  logic        [        PORT_W-1:0]                     s5_port_r;
  logic                                                 s5_proc_r;
  logic        [        TURN_W-1:0]                     s5_phase_r;
  logic        [        PORT_W-1:0]                     s6_port_r;
  logic                                                 s6_proc_r;
  logic        [        PORT_W-1:0]                     s7_port_r;
  logic                                                 s7_proc_r;
  logic        [        PORT_W-1:0]                     s8_port_r;
  logic                                                 s8_proc_r;

  // Datapath
  logic signed [          PF_W-1:0]                     s1_pf_i;
  logic signed [          PF_W-1:0]                     s1_pf_q;
  logic signed [          VA_W-1:0]                     s1_pf_scaled_i;
  logic signed [          VA_W-1:0]                     s1_pf_scaled_q;
  logic signed [          VA_W-1:0]                     s1_x_scaled_i;
  logic signed [          VA_W-1:0]                     s1_x_scaled_q;
  logic signed [           P_W-1:0]                     s2_p_i;
  logic signed [           P_W-1:0]                     s2_p_q;
  logic signed [             X_W:0]                     s2_diff_i;
  logic signed [             X_W:0]                     s2_diff_q;
  logic signed [          VA_W-1:0]                     s2_v_i;
  logic signed [          VA_W-1:0]                     s2_v_q;
  logic signed [           T_W-1:0]                     s3_tone_i;
  logic signed [           T_W-1:0]                     s3_tone_q;
  logic signed [        GRAD_W-1:0]                     s3_grad;
  logic signed [    FREQ_SUM_W-1:0]                     s4_freq_sum;
  logic signed [  NOTCH_FREQ_W-1:0]                     s4_freq_nxt;
  logic signed [  NOTCH_FREQ_W-1:0]                     s4_freq_write;
  logic signed [        COEF_W-1:0]                     s8_cos;
  logic signed [        COEF_W-1:0]                     s8_sin;

  function automatic logic signed [X_W-1:0] clamp_output(logic signed [X_W:0] value);
    if (value > E_MAX) begin
      return X_W'(E_MAX);
    end else if (value < -E_MAX) begin
      return X_W'(-E_MAX);
    end else begin
      return X_W'(value);
    end
  endfunction

  // Rounds value / 2^(15 + 12) toward zero
  function automatic logic signed [T_W-1:0] shift_to_zero(logic signed [VA_W-1:0] value);
    logic inexact;
    inexact = value[VA_W-1] && value[VA_SHIFT-1:0] != '0;
    return T_W'(value >>> VA_SHIFT) + T_W'(inexact);
  endfunction

  function automatic logic in_range(logic signed [X_W-1:0] value);
    return value <= X_W'(E_MAX) && value >= -X_W'(E_MAX);
  endfunction

  function automatic logic tone_fits(logic signed [VA_W-1:0] value);
    logic signed [VA_W-1:0] floored;
    floored = value >>> VA_SHIFT;
    return floored < VA_W'((1 << (T_W - 1)) - 1) && floored >= -VA_W'(1 << (T_W - 1));
  endfunction

  // Per-port state
  for (genvar p = 0; p < TDM_SLOTS; p++) begin : g_port
    if (p < NUM_PORTS) begin : g_present
      logic signed [         T_W-1:0] tone_i_r;
      logic signed [         T_W-1:0] tone_q_r;
      logic signed [NOTCH_FREQ_W-1:0] freq_r;
      logic        [      WARM_W-1:0] warm_r;
      logic signed [      COEF_W-1:0] coef_cos_r;
      logic signed [      COEF_W-1:0] coef_sin_r;
      logic signed [      COEF_W-1:0] hand_cos_r;
      logic signed [      COEF_W-1:0] hand_sin_r;
      logic signed [      COEF_W-1:0] use_cos_r;
      logic signed [      COEF_W-1:0] use_sin_r;
      logic                           down_pass;
      logic                           clear;

      assign en[p]     = i_en[p];
      assign start[p]  = i_start[p];
      assign radius[p] = i_radius[p];
      assign step[p]   = i_step[p];

      // The port's slot passing while the port is down clears the state. The
      // first sample after the port comes up passes down too, and clears the
      // state itself as a realign sample.
      assign down_pass = i_port == PORT_W'(p) && !i_up && !(i_valid && i_realign);
      assign clear     = !en[p] || down_pass;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          warm_r <= WARM_W'(WARMUP_SAMPLES);
        end else if (clear) begin
          warm_r <= WARM_W'(WARMUP_SAMPLES);
        end else if (i_port == PORT_W'(p) && s0_active) begin
          warm_r <= s0_warm_nxt;
        end
      end

      always_comb begin
        tone_i_nxt[p] = tone_i_r;
        tone_q_nxt[p] = tone_q_r;
        if (!i_rst_n || clear) begin
          tone_i_nxt[p] = '0;
          tone_q_nxt[p] = '0;
        end else if (s3_port_r == PORT_W'(p) && s3_filter_r) begin
          tone_i_nxt[p] = s3_tone_i;
          tone_q_nxt[p] = s3_tone_q;
        end else if (s3_port_r == PORT_W'(p) && s3_reset_r) begin
          tone_i_nxt[p] = '0;
          tone_q_nxt[p] = '0;
        end
      end

      always_ff @(posedge i_clk) begin
        tone_i_r <= tone_i_nxt[p];
        tone_q_r <= tone_q_nxt[p];
      end

      always_comb begin
        freq_held[p] = freq_r;
        if (!i_rst_n) begin
          freq_held[p] = '0;
        end else if (clear) begin
          freq_held[p] = start[p];
        end
      end

      assign freq_nxt[p] = i_rst_n && !clear && s4_port_r == PORT_W'(p)
          && (s4_filter_r || s4_reset_r) ? s4_freq_write : freq_held[p];

      always_ff @(posedge i_clk) begin
        freq_r <= freq_nxt[p];
      end

      // Coefficient hand-over: written in stage 8, moved in stages 5 and 2,
      // used in stage 0. Only processed samples move it, so the coefficient a
      // sample uses always comes from the frequency three samples back.
      always_ff @(posedge i_clk) begin
        if (s8_port_r == PORT_W'(p) && s8_proc_r) begin
          coef_cos_r <= s8_cos;
          coef_sin_r <= s8_sin;
        end
        if (s5_port_r == PORT_W'(p) && s5_proc_r) begin
          hand_cos_r <= coef_cos_r;
          hand_sin_r <= coef_sin_r;
        end
        use_cos_r <= use_cos_nxt[p];
        use_sin_r <= use_sin_nxt[p];
      end

      assign use_cos_nxt[p] = s2_port_r == PORT_W'(p) && s2_proc_r ? hand_cos_r : use_cos_r;
      assign use_sin_nxt[p] = s2_port_r == PORT_W'(p) && s2_proc_r ? hand_sin_r : use_sin_r;

      assign warm[p]        = warm_r;
      assign o_freq[p]      = freq_r;
    end else begin : g_absent
      assign en[p]          = 1'b0;
      assign start[p]       = '0;
      assign radius[p]      = '0;
      assign step[p]        = '0;
      assign tone_i_nxt[p]  = '0;
      assign tone_q_nxt[p]  = '0;
      assign freq_nxt[p]    = '0;
      assign freq_held[p]   = '0;
      assign warm[p]        = '0;
      assign use_cos_nxt[p] = '0;
      assign use_sin_nxt[p] = '0;
    end
  end

  // The round robin brings the slot after i_port to stage 0 next, so its
  // estimate and coefficient are fetched a cycle early, including a write that
  // lands this cycle. This takes the port multiplexer off the multiplier path.
  assign next_port = i_port + PORT_W'(1);

  always_ff @(posedge i_clk) begin
    next_tone_i_high_r <= tone_i_nxt[next_port][T_W-1:TONE_LOW_W];
    next_tone_q_high_r <= tone_q_nxt[next_port][T_W-1:TONE_LOW_W];
    next_tone_i_low_r  <= {1'b0, tone_i_nxt[next_port][TONE_LOW_W-1:0]};
    next_tone_q_low_r  <= {1'b0, tone_q_nxt[next_port][TONE_LOW_W-1:0]};
    next_cos_r         <= use_cos_nxt[next_port];
    next_sin_r         <= use_sin_nxt[next_port];
  end

  // Stage 4 likewise takes the frequency of the slot now in stage 3. Stage 4
  // writes the frequency of another port, so the read skips that write, which
  // keeps the adder and clamp off this path.
  always_ff @(posedge i_clk) begin
    next_freq_r <= freq_held[s3_port_r];
  end

  // Stage 0: sample class, warm-up count and the prediction products
  assign s0_active   = i_valid && en[i_port];
  assign s0_warm     = i_realign ? WARM_W'(WARMUP_SAMPLES) : warm[i_port];
  assign s0_proc     = s0_active && !i_erased;
  assign s0_filter   = s0_proc && s0_warm == '0;
  assign s0_reset    = s0_active && !s0_filter && (i_realign || !i_erased);
  assign s0_warm_nxt = s0_proc && s0_warm != '0 ? s0_warm - WARM_W'(1) : s0_warm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_proc_r   <= 1'b0;
      s1_filter_r <= 1'b0;
      s1_reset_r  <= 1'b0;
    end else begin
      s1_proc_r   <= s0_proc;
      s1_filter_r <= s0_filter;
      s1_reset_r  <= s0_reset;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_port_r   <= i_port;
    s1_align_r  <= NOTCH_RADIUS_W'(RADIUS_MAX) - radius[i_port];
    s1_step_r   <= step[i_port];
    s1_x_i_r    <= i_x_i;
    s1_x_q_r    <= i_x_q;
    s1_cos_high_i_r <= next_cos_r * next_tone_i_high_r;
    s1_cos_high_q_r <= next_cos_r * next_tone_q_high_r;
    s1_sin_high_i_r <= next_sin_r * next_tone_i_high_r;
    s1_sin_high_q_r <= next_sin_r * next_tone_q_high_r;
    s1_cos_low_i_r  <= next_cos_r * next_tone_i_low_r;
    s1_cos_low_q_r  <= next_cos_r * next_tone_q_low_r;
    s1_sin_low_i_r  <= next_sin_r * next_tone_i_low_r;
    s1_sin_low_q_r  <= next_sin_r * next_tone_q_low_r;
  end

  // Stage 1: prediction. Stage 0 took each product in two halves of the tone
  // estimate and registered all eight apart, because one 16 x 22 multiply, or
  // two narrower ones and their sum, does not fit a cycle. The rotation's sums
  // are taken here in one adder tree with the halves. The estimate sum V is
  // built scaled by 2^(12 - R), so the terms that depend on the radius are
  // shifted here and the rounding in stage 3 takes a fixed shift.
  assign s1_pf_i = ((PF_W'(s1_cos_high_i_r) - PF_W'(s1_sin_high_q_r)) <<< TONE_LOW_W)
      + PF_W'(s1_cos_low_i_r) - PF_W'(s1_sin_low_q_r);
  assign s1_pf_q = ((PF_W'(s1_cos_high_q_r) + PF_W'(s1_sin_high_i_r)) <<< TONE_LOW_W)
      + PF_W'(s1_cos_low_q_r) + PF_W'(s1_sin_low_i_r);
  assign s1_pf_scaled_i = VA_W'(s1_pf_i) <<< s1_align_r;
  assign s1_pf_scaled_q = VA_W'(s1_pf_q) <<< s1_align_r;
  assign s1_x_scaled_i = (VA_W'(s1_x_i_r) <<< P_SHIFT) <<< s1_align_r;
  assign s1_x_scaled_q = (VA_W'(s1_x_q_r) <<< P_SHIFT) <<< s1_align_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_proc_r   <= 1'b0;
      s2_filter_r <= 1'b0;
      s2_reset_r  <= 1'b0;
    end else begin
      s2_proc_r   <= s1_proc_r;
      s2_filter_r <= s1_filter_r;
      s2_reset_r  <= s1_reset_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_port_r   <= s1_port_r;
    s2_step_r   <= s1_step_r;
    s2_x_i_r    <= s1_x_i_r;
    s2_x_q_r    <= s1_x_q_r;
    s2_pf_i_r   <= s1_pf_i;
    s2_pf_q_r   <= s1_pf_q;
    s2_pf_scaled_i_r <= s1_pf_scaled_i;
    s2_pf_scaled_q_r <= s1_pf_scaled_q;
    s2_x_scaled_i_r <= s1_x_scaled_i;
    s2_x_scaled_q_r <= s1_x_scaled_q;
  end

  // Stage 2: output, tone estimate sum and gradient products
  assign s2_p_i = P_W'(s2_pf_i_r >>> P_SHIFT);
  assign s2_p_q = P_W'(s2_pf_q_r >>> P_SHIFT);
  assign s2_diff_i = (X_W + 1)'(s2_x_i_r) - (X_W + 1)'(s2_p_i);
  assign s2_diff_q = (X_W + 1)'(s2_x_q_r) - (X_W + 1)'(s2_p_q);
  assign s2_v_i = (VA_W'(s2_pf_i_r) <<< RADIUS_MAX) - s2_pf_scaled_i_r + s2_x_scaled_i_r;
  assign s2_v_q = (VA_W'(s2_pf_q_r) <<< RADIUS_MAX) - s2_pf_scaled_q_r + s2_x_scaled_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_proc_r   <= 1'b0;
      s3_filter_r <= 1'b0;
      s3_reset_r  <= 1'b0;
    end else begin
      s3_proc_r   <= s2_proc_r;
      s3_filter_r <= s2_filter_r;
      s3_reset_r  <= s2_reset_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_port_r   <= s2_port_r;
    s3_step_r   <= s2_step_r;
    s3_e_i_r    <= s2_filter_r ? clamp_output(s2_diff_i) : s2_x_i_r;
    s3_e_q_r    <= s2_filter_r ? clamp_output(s2_diff_q) : s2_x_q_r;
    s3_v_i_r    <= s2_v_i;
    s3_v_q_r    <= s2_v_q;
    s3_grad_q_r <= s2_x_q_r * s2_p_i;
    s3_grad_i_r <= s2_x_i_r * s2_p_q;
  end

  assign o_e_i = s3_e_i_r;
  assign o_e_q = s3_e_q_r;

  // Stage 3: new tone estimate and frequency step
  assign s3_tone_i = shift_to_zero(s3_v_i_r);
  assign s3_tone_q = shift_to_zero(s3_v_q_r);
  assign s3_grad = GRAD_W'(s3_grad_q_r) - GRAD_W'(s3_grad_i_r);

  // The bit below the shift rounds the step to nearest. It enters the next
  // stage's adder as a carry, so the shift stage gains no adder.
  assign s3_round = s3_step_r != '0 && s3_grad[{1'b0, s3_step_r-1'b1}];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_proc_r   <= 1'b0;
      s4_filter_r <= 1'b0;
      s4_reset_r  <= 1'b0;
    end else begin
      s4_proc_r   <= s3_proc_r;
      s4_filter_r <= s3_filter_r;
      s4_reset_r  <= s3_reset_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_port_r  <= s3_port_r;
    s4_delta_r <= s3_grad >>> s3_step_r;
    s4_round_r <= s3_round;
  end

  // Stage 4: frequency update, clamped
  assign s4_freq_sum = FREQ_SUM_W'(next_freq_r) + FREQ_SUM_W'(s4_delta_r) + FREQ_SUM_W'(s4_round_r);
  assign s4_freq_nxt = s4_freq_sum > FREQ_MAX ? NOTCH_FREQ_W'(FREQ_MAX)
                     : s4_freq_sum < -FREQ_MAX ? NOTCH_FREQ_W'(-FREQ_MAX)
                     : NOTCH_FREQ_W'(s4_freq_sum);
  assign s4_freq_write = s4_filter_r ? s4_freq_nxt : start[s4_port_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_proc_r <= 1'b0;
      s6_proc_r <= 1'b0;
      s7_proc_r <= 1'b0;
      s8_proc_r <= 1'b0;
    end else begin
      s5_proc_r <= s4_proc_r;
      s6_proc_r <= s5_proc_r;
      s7_proc_r <= s6_proc_r;
      s8_proc_r <= s7_proc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_port_r  <= s4_port_r;
    s5_phase_r <= s4_freq_write[NOTCH_FREQ_W-1-:TURN_W];
    s6_port_r  <= s5_port_r;
    s7_port_r  <= s6_port_r;
    s8_port_r  <= s7_port_r;
  end

  // Stages 5 to 8: coefficient of the new frequency
  grd_notch_coef #(
      .TURN_W(TURN_W),
      .COEF_W(COEF_W)
  ) u_coef (
      .i_clk  (i_clk),
      .i_phase(s5_phase_r),
      .o_cos  (s8_cos),
      .o_sin  (s8_sin)
  );

  // Range checks of the specification's bounds
  // verilog_format: off
  a_round_robin: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_port == s1_port_r + PORT_W'(1))
    else $error("%m: slots out of round-robin order");
  a_port_present: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> 32'(i_port) < NUM_PORTS)
    else $error("%m: sample from an absent port");
  a_input_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_proc |-> in_range(i_x_i) && in_range(i_x_q))
    else $error("%m: notch input outside +-32767");
  a_radius_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s0_active |-> 32'(radius[i_port]) <= RADIUS_MAX)
    else $error("%m: radius above %0d", RADIUS_MAX);
  a_prediction_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_filter_r |-> (s2_pf_i_r >>> P_SHIFT) == PF_W'(s2_p_i)
          && (s2_pf_q_r >>> P_SHIFT) == PF_W'(s2_p_q))
    else $error("%m: prediction left its %0d bits", P_W);
  a_tone_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_filter_r |-> tone_fits(s3_v_i_r) && tone_fits(s3_v_q_r))
    else $error("%m: tone estimate left its %0d bits", T_W);
  a_freq_read_apart: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_filter_r && (s4_filter_r || s4_reset_r) |-> s3_port_r != s4_port_r)
    else $error("%m: stage 3 reads the frequency that stage 4 writes");
  a_freq_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_filter_r |-> s4_freq_nxt <= NOTCH_FREQ_W'(FREQ_MAX)
          && s4_freq_nxt >= -NOTCH_FREQ_W'(FREQ_MAX))
    else $error("%m: frequency outside its range");
  // verilog_format: on

endmodule
