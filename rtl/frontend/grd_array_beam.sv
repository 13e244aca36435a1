// Beam former: one beam per cycle from the held elements of a round
//
// Each cycle takes one beam's weight row and gain with the round's element
// samples, forms the complex products, sums them over the elements in a
// two-level tree and applies the power-of-two gain with rounding and
// saturation. The reduced beam for the adaptation and the output power for
// the automatic gain leave on the way.
module grd_array_beam
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int OUT_DELAY = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Beam issue
    input logic                                   i_valid,
    input logic        [     PORT_W-1:0]          i_beam,
    input logic        [HIST_SLOT_W-1:0]          i_slot,
    input logic                                   i_erased,
    input logic signed [  NUM_PORTS-1:0][X_W-1:0] i_x_i,
    input logic signed [  NUM_PORTS-1:0][X_W-1:0] i_x_q,
    input weight_t     [  NUM_PORTS-1:0]          i_weight,
    input logic signed [BEAM_GAIN_W-1:0]          i_gain,
    input logic                                   i_mark,
    input logic                                   i_realign,
    input logic                                   i_up,
    input logic        [  SMP_IDX_W-1:0]          i_index,

    // Reduced beam for the adaptation, one cycle after the sums
    output logic                          o_ya_valid,
    output logic        [     PORT_W-1:0] o_ya_beam,
    output logic        [HIST_SLOT_W-1:0] o_ya_slot,
    output logic signed [       YA_W-1:0] o_ya_re,
    output logic signed [       YA_W-1:0] o_ya_im,

    // Output power for the automatic gain
    output logic                    o_power_valid,
    output logic [      PORT_W-1:0] o_power_beam,
    output logic [ HIST_SLOT_W-1:0] o_power_slot,
    output logic [GAIN_POWER_W-1:0] o_power,

    output arr_smp_t o_smp
);

  localparam int PART_SHIFT = WEIGHT_W / 2;
  localparam int PART_W = X_W + PART_SHIFT + 1;
  localparam int TERM_W = 2 * X_W;
  localparam int PAIR_W = TERM_W + 1;
  localparam int SUM_W = PAIR_W + 1;
  localparam int PAIRS = TREE_WIDTH / 2;
  localparam int Z_W = ARR_Y_W;
  localparam int Z8_W = Z_W - 8;

  typedef struct packed {
    logic                   valid;
    logic [PORT_W-1:0]      beam;
    logic [HIST_SLOT_W-1:0] slot;
    logic                   erased;
    logic                   mark;
    logic                   realign;
    logic                   up;
    logic [SMP_IDX_W-1:0]   index;
  } beam_tag_t;

  // Stage registers
  beam_tag_t                     mul_tag_r;
  logic signed [BEAM_GAIN_W-1:0] mul_gain_r;
  logic signed [     PART_W-1:0] prod_rr_hi_r[TREE_WIDTH];
  logic signed [     PART_W-1:0] prod_rr_lo_r[TREE_WIDTH];
  logic signed [     PART_W-1:0] prod_iq_hi_r[TREE_WIDTH];
  logic signed [     PART_W-1:0] prod_iq_lo_r[TREE_WIDTH];
  logic signed [     PART_W-1:0] prod_rq_hi_r[TREE_WIDTH];
  logic signed [     PART_W-1:0] prod_rq_lo_r[TREE_WIDTH];
  logic signed [     PART_W-1:0] prod_ii_hi_r[TREE_WIDTH];
  logic signed [     PART_W-1:0] prod_ii_lo_r[TREE_WIDTH];

  beam_tag_t                     term_tag_r;
  logic signed [BEAM_GAIN_W-1:0] term_gain_r;
  logic signed [     TERM_W-1:0] term_re_r   [TREE_WIDTH];
  logic signed [     TERM_W-1:0] term_im_r   [TREE_WIDTH];

  beam_tag_t                     pair_tag_r;
  logic signed [BEAM_GAIN_W-1:0] pair_gain_r;
  logic signed [     PAIR_W-1:0] pair_re_r   [     PAIRS];
  logic signed [     PAIR_W-1:0] pair_im_r   [     PAIRS];

  beam_tag_t                     sum_tag_r;
  logic signed [BEAM_GAIN_W-1:0] sum_gain_r;
  logic signed [      SUM_W-1:0] sum_re_r;
  logic signed [      SUM_W-1:0] sum_im_r;

  beam_tag_t                     shift_tag_r;
  logic signed [      SUM_W-1:0] shift_re_r;
  logic signed [      SUM_W-1:0] shift_im_r;

  beam_tag_t                     out_tag_r;
  logic signed [        Z_W-1:0] out_re_r;
  logic signed [        Z_W-1:0] out_im_r;

  // Elements padded to the tree, absent ones zero
  logic signed [        X_W-1:0] x_i         [TREE_WIDTH];
  logic signed [        X_W-1:0] x_q         [TREE_WIDTH];
  weight_t     [ TREE_WIDTH-1:0] weight;

  for (genvar k = 0; k < TREE_WIDTH; k++) begin : g_pad
    if (k < NUM_PORTS) begin : g_element
      assign x_i[k]    = i_x_i[k];
      assign x_q[k]    = i_x_q[k];
      assign weight[k] = i_weight[k];
    end else begin : g_absent
      assign x_i[k]    = '0;
      assign x_q[k]    = '0;
      assign weight[k] = '0;
    end
  end

  function automatic logic signed [Z_W-1:0] sat_beam(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(BEAM_MAX)) begin
      return Z_W'(BEAM_MAX);
    end else if (value < -SUM_W'(BEAM_MAX)) begin
      return -Z_W'(BEAM_MAX);
    end else begin
      return value[Z_W-1:0];
    end
  endfunction

  function automatic logic signed [YA_W-1:0] sat_reduced(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(YA_MAX)) begin
      return YA_W'(YA_MAX);
    end else if (value < -SUM_W'(YA_MAX)) begin
      return -YA_W'(YA_MAX);
    end else begin
      return value[YA_W-1:0];
    end
  endfunction

  // Tag and gain of each stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_tag_r.valid   <= 1'b0;
      term_tag_r.valid  <= 1'b0;
      pair_tag_r.valid  <= 1'b0;
      sum_tag_r.valid   <= 1'b0;
      shift_tag_r.valid <= 1'b0;
      out_tag_r.valid   <= 1'b0;
    end else begin
      mul_tag_r.valid   <= i_valid;
      term_tag_r.valid  <= mul_tag_r.valid;
      pair_tag_r.valid  <= term_tag_r.valid;
      sum_tag_r.valid   <= pair_tag_r.valid;
      shift_tag_r.valid <= sum_tag_r.valid;
      out_tag_r.valid   <= shift_tag_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_tag_r.beam                     <= i_beam;
    mul_tag_r.slot                     <= i_slot;
    mul_tag_r.erased                   <= i_erased;
    mul_tag_r.mark                     <= i_mark;
    mul_tag_r.realign                  <= i_realign;
    mul_tag_r.up                       <= i_up;
    mul_tag_r.index                    <= i_index;
    mul_gain_r                         <= i_gain;

    term_tag_r[$bits(beam_tag_t)-2:0]  <= mul_tag_r[$bits(beam_tag_t)-2:0];
    pair_tag_r[$bits(beam_tag_t)-2:0]  <= term_tag_r[$bits(beam_tag_t)-2:0];
    sum_tag_r[$bits(beam_tag_t)-2:0]   <= pair_tag_r[$bits(beam_tag_t)-2:0];
    shift_tag_r[$bits(beam_tag_t)-2:0] <= sum_tag_r[$bits(beam_tag_t)-2:0];
    out_tag_r[$bits(beam_tag_t)-2:0]   <= shift_tag_r[$bits(beam_tag_t)-2:0];
    term_gain_r                        <= mul_gain_r;
    pair_gain_r                        <= term_gain_r;
    sum_gain_r                         <= pair_gain_r;
  end

  // Products, each as two partial products against the weight's upper
  // (signed) and lower (unsigned) byte. A full 16 x 16 product with its
  // operand fan-out missed the clock in synthesis of the large top, and the
  // halves are added back exactly with the terms below.
  function automatic logic signed [PART_W-1:0] upper_part(logic signed [X_W-1:0] x,
                                                          logic [PART_SHIFT-1:0] upper);
    return PART_W'(x * $signed(upper));
  endfunction

  function automatic logic signed [PART_W-1:0] lower_part(logic signed [X_W-1:0] x,
                                                          logic [PART_SHIFT-1:0] lower);
    return PART_W'(x * $signed({1'b0, lower}));
  endfunction

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TREE_WIDTH; k++) begin
      prod_rr_hi_r[k] <= upper_part(x_i[k], weight[k].re[WEIGHT_W-1:PART_SHIFT]);
      prod_rr_lo_r[k] <= lower_part(x_i[k], weight[k].re[PART_SHIFT-1:0]);
      prod_iq_hi_r[k] <= upper_part(x_q[k], weight[k].im[WEIGHT_W-1:PART_SHIFT]);
      prod_iq_lo_r[k] <= lower_part(x_q[k], weight[k].im[PART_SHIFT-1:0]);
      prod_rq_hi_r[k] <= upper_part(x_q[k], weight[k].re[WEIGHT_W-1:PART_SHIFT]);
      prod_rq_lo_r[k] <= lower_part(x_q[k], weight[k].re[PART_SHIFT-1:0]);
      prod_ii_hi_r[k] <= upper_part(x_i[k], weight[k].im[WEIGHT_W-1:PART_SHIFT]);
      prod_ii_lo_r[k] <= lower_part(x_i[k], weight[k].im[PART_SHIFT-1:0]);
    end
  end

  // Terms conj(w) x of each element
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TREE_WIDTH; k++) begin
      term_re_r[k] <= (TERM_W'(prod_rr_hi_r[k]) <<< PART_SHIFT) + TERM_W'(prod_rr_lo_r[k])
          + (TERM_W'(prod_iq_hi_r[k]) <<< PART_SHIFT) + TERM_W'(prod_iq_lo_r[k]);
      term_im_r[k] <= (TERM_W'(prod_rq_hi_r[k]) <<< PART_SHIFT) + TERM_W'(prod_rq_lo_r[k])
          - (TERM_W'(prod_ii_hi_r[k]) <<< PART_SHIFT) - TERM_W'(prod_ii_lo_r[k]);
    end
  end

  // Adder tree
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      pair_re_r[p] <= PAIR_W'(term_re_r[2*p]) + PAIR_W'(term_re_r[2*p+1]);
      pair_im_r[p] <= PAIR_W'(term_im_r[2*p]) + PAIR_W'(term_im_r[2*p+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_re_r <= SUM_W'(pair_re_r[0]) + SUM_W'(pair_re_r[1]);
    sum_im_r <= SUM_W'(pair_im_r[0]) + SUM_W'(pair_im_r[1]);
  end

  // Gain: shift by all but the last bit of 14 - g, which the rounding add takes
  logic [GAIN_SHIFT_W-1:0] pre_shift;
  assign pre_shift = GAIN_SHIFT_W'(WEIGHT_FRAC - 1) - GAIN_SHIFT_W'(sum_gain_r);

  always_ff @(posedge i_clk) begin
    shift_re_r <= sum_re_r >>> pre_shift;
    shift_im_r <= sum_im_r >>> pre_shift;
  end

  logic signed [SUM_W-1:0] round_re;
  logic signed [SUM_W-1:0] round_im;
  assign round_re = (shift_re_r + SUM_W'(1)) >>> 1;
  assign round_im = (shift_im_r + SUM_W'(1)) >>> 1;

  always_ff @(posedge i_clk) begin
    out_re_r <= shift_tag_r.erased ? '0 : sat_beam(round_re);
    out_im_r <= shift_tag_r.erased ? '0 : sat_beam(round_im);
  end

  // Reduced beam at unit gain
  logic signed [SUM_W-1:0] reduced_re;
  logic signed [SUM_W-1:0] reduced_im;
  assign reduced_re = ((sum_re_r >>> (YA_SHIFT - 1)) + SUM_W'(1)) >>> 1;
  assign reduced_im = ((sum_im_r >>> (YA_SHIFT - 1)) + SUM_W'(1)) >>> 1;

  always_ff @(posedge i_clk) begin
    o_ya_re <= sat_reduced(reduced_re);
    o_ya_im <= sat_reduced(reduced_im);
  end

  assign o_ya_valid = shift_tag_r.valid && !shift_tag_r.erased;
  assign o_ya_beam  = shift_tag_r.beam;
  assign o_ya_slot  = shift_tag_r.slot;

  // Output power of the beam after its gain
  logic signed [Z8_W-1:0] z8_re;
  logic signed [Z8_W-1:0] z8_im;
  assign z8_re         = Z8_W'(out_re_r >>> 8);
  assign z8_im         = Z8_W'(out_im_r >>> 8);
  assign o_power       = GAIN_POWER_W'(z8_re * z8_re) + GAIN_POWER_W'(z8_im * z8_im);
  assign o_power_valid = out_tag_r.valid && !out_tag_r.erased;
  assign o_power_beam  = out_tag_r.beam;
  assign o_power_slot  = out_tag_r.slot;

  // Delay to the fixed latency
  arr_smp_t [OUT_DELAY:0] delay;

  always_comb begin
    delay[0]         = '0;
    delay[0].valid   = out_tag_r.valid;
    delay[0].port    = out_tag_r.beam;
    delay[0].erased  = out_tag_r.erased;
    delay[0].y_i     = out_re_r;
    delay[0].y_q     = out_im_r;
    delay[0].mark    = out_tag_r.mark;
    delay[0].realign = out_tag_r.realign;
    delay[0].up      = out_tag_r.up;
    delay[0].index   = out_tag_r.index;
  end

  for (genvar d = 1; d <= OUT_DELAY; d++) begin : g_delay
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        delay[d] <= '0;
      end else begin
        delay[d] <= delay[d-1];
      end
    end
  end

  assign o_smp = delay[OUT_DELAY];

  // Pipeline checks
  // verilog_format: off
  a_beam_present: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> 32'(i_beam) < NUM_PORTS)
    else $error("%m: beam of an absent port");
  a_gain_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_gain >= BEAM_GAIN_W'(GAIN_MIN) && i_gain <= BEAM_GAIN_W'(GAIN_MAX))
    else $error("%m: gain exponent out of range");
  a_one_beam_per_cycle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && mul_tag_r.valid |-> i_beam != mul_tag_r.beam)
    else $error("%m: one beam issued in two adjacent cycles");
  // verilog_format: on

endmodule
