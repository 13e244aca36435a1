// Notch coefficient from a phase word: table lookup and first-order interpolation
//
// The top ten phase bits pick a midpoint of a 1,024-entry sine period, kept as
// a quarter-wave table, and the next eight bits give the offset from it. The
// interpolation adds the offset times the other component, so cosine and sine
// each take one multiply, split in four parts of the offset to fit a cycle.
// The result appears three cycles after i_phase.
module grd_notch_coef #(
    parameter int TURN_W = 18,
    parameter int COEF_W = 16
) (
    input  logic                     i_clk,
    input  logic        [TURN_W-1:0] i_phase,
    output logic signed [COEF_W-1:0] o_cos,
    output logic signed [COEF_W-1:0] o_sin
);

  localparam int INDEX_W = 10;
  localparam int FINE_W = TURN_W - INDEX_W;
  localparam int QUARTER_W = INDEX_W - 2;
  localparam int TABLE_W = 18;
  localparam int MAG_W = TABLE_W - 1;
  localparam int TWO_PI_W = 17;
  localparam int ANGLE_FULL_W = FINE_W + TWO_PI_W;
  localparam int OFFSET_W = 15;
  localparam int OFFSET_LEAST_W = 4;
  localparam int OFFSET_LOW_W = 4;
  localparam int OFFSET_MID_W = 4;
  localparam int OFFSET_TOP_W = OFFSET_W - OFFSET_MID_W - OFFSET_LOW_W - OFFSET_LEAST_W;
  localparam int LOW_SHIFT = OFFSET_LEAST_W;
  localparam int MID_SHIFT = LOW_SHIFT + OFFSET_LOW_W;
  localparam int TOP_SHIFT = MID_SHIFT + OFFSET_MID_W;
  localparam int TOP_PRODUCT_W = OFFSET_TOP_W + TABLE_W;
  localparam int MID_PRODUCT_W = OFFSET_MID_W + 1 + TABLE_W;
  localparam int LOW_PRODUCT_W = OFFSET_LOW_W + 1 + TABLE_W;
  localparam int LEAST_PRODUCT_W = OFFSET_LEAST_W + 1 + TABLE_W;
  localparam int ANGLE_SHIFT = 9;
  localparam int ALIGN = 22;
  localparam int SUM_W = TABLE_W + ALIGN + 1;
  localparam int OUT_SHIFT = 24;
  localparam int ROUND_W = SUM_W - OUT_SHIFT;
  localparam logic signed [TWO_PI_W-1:0] TWO_PI = TWO_PI_W'(51472);
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [ROUND_W-1:0] COEF_MAX = (ROUND_W)'((1 << (COEF_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] COEF_MIN = -COEF_MAX - 1;

  logic        [        INDEX_W-1:0] index;
  logic        [      QUARTER_W-1:0] step;
  logic signed [         FINE_W-1:0] fine;
  logic signed [   ANGLE_FULL_W-1:0] angle_full;
  logic        [      QUARTER_W-1:0] sin_addr;
  logic        [      QUARTER_W-1:0] cos_addr;
  logic        [          MAG_W-1:0] sin_mag;
  logic        [          MAG_W-1:0] cos_mag;
  logic                              sin_neg;
  logic                              cos_neg;

  logic signed [        TABLE_W-1:0] a_sin_r;
  logic signed [        TABLE_W-1:0] a_cos_r;
  logic signed [       OFFSET_W-1:0] a_angle_r;

  logic signed [   OFFSET_TOP_W-1:0] a_angle_top;
  logic signed [     OFFSET_MID_W:0] a_angle_mid;
  logic signed [     OFFSET_LOW_W:0] a_angle_low;
  logic signed [   OFFSET_LEAST_W:0] a_angle_least;

  logic signed [        TABLE_W-1:0] b_sin_r;
  logic signed [        TABLE_W-1:0] b_cos_r;
  logic signed [  TOP_PRODUCT_W-1:0] b_top_cos_r;
  logic signed [  TOP_PRODUCT_W-1:0] b_top_sin_r;
  logic signed [  MID_PRODUCT_W-1:0] b_mid_cos_r;
  logic signed [  MID_PRODUCT_W-1:0] b_mid_sin_r;
  logic signed [  LOW_PRODUCT_W-1:0] b_low_cos_r;
  logic signed [  LOW_PRODUCT_W-1:0] b_low_sin_r;
  logic signed [LEAST_PRODUCT_W-1:0] b_least_cos_r;
  logic signed [LEAST_PRODUCT_W-1:0] b_least_sin_r;

  logic signed [          SUM_W-1:0] cos_sum;
  logic signed [          SUM_W-1:0] sin_sum;
  logic signed [        ROUND_W-1:0] c_cos_round_r;
  logic signed [        ROUND_W-1:0] c_sin_round_r;

  function automatic logic signed [COEF_W-1:0] saturate(logic signed [ROUND_W-1:0] value);
    if (value > COEF_MAX) begin
      return COEF_W'(COEF_MAX);
    end else if (value < COEF_MIN) begin
      return COEF_W'(COEF_MIN);
    end else begin
      return COEF_W'(value);
    end
  endfunction

  // Phase split
  assign index      = i_phase[TURN_W-1-:INDEX_W];
  assign step       = index[QUARTER_W-1:0];
  assign fine       = {~i_phase[FINE_W-1], i_phase[FINE_W-2:0]};
  assign angle_full = fine * TWO_PI;

  // Quadrant folding; the cosine index is a quarter period on
  assign sin_addr   = index[QUARTER_W] ? ~step : step;
  assign cos_addr   = index[QUARTER_W] ? step : ~step;
  assign sin_neg    = index[QUARTER_W+1];
  assign cos_neg    = index[QUARTER_W+1] ^ index[QUARTER_W];

  grd_notch_table u_sin_table (
      .i_index(sin_addr),
      .o_value(sin_mag)
  );

  grd_notch_table u_cos_table (
      .i_index(cos_addr),
      .o_value(cos_mag)
  );

  always_ff @(posedge i_clk) begin
    a_sin_r   <= sin_neg ? -$signed({1'b0, sin_mag}) : $signed({1'b0, sin_mag});
    a_cos_r   <= cos_neg ? -$signed({1'b0, cos_mag}) : $signed({1'b0, cos_mag});
    a_angle_r <= OFFSET_W'(angle_full >>> ANGLE_SHIFT);
  end

  // Interpolation products, by the signed top and three unsigned lower parts
  // of the offset. We use four parts because with three, the product of the
  // low eight bits missed the clock in synthesis of the large top.
  assign a_angle_top   = a_angle_r[OFFSET_W-1:TOP_SHIFT];
  assign a_angle_mid   = $signed({1'b0, a_angle_r[TOP_SHIFT-1:MID_SHIFT]});
  assign a_angle_low   = $signed({1'b0, a_angle_r[MID_SHIFT-1:LOW_SHIFT]});
  assign a_angle_least = $signed({1'b0, a_angle_r[LOW_SHIFT-1:0]});

  always_ff @(posedge i_clk) begin
    b_sin_r       <= a_sin_r;
    b_cos_r       <= a_cos_r;
    b_top_cos_r   <= a_angle_top * a_cos_r;
    b_top_sin_r   <= a_angle_top * a_sin_r;
    b_mid_cos_r   <= a_angle_mid * a_cos_r;
    b_mid_sin_r   <= a_angle_mid * a_sin_r;
    b_low_cos_r   <= a_angle_low * a_cos_r;
    b_low_sin_r   <= a_angle_low * a_sin_r;
    b_least_cos_r <= a_angle_least * a_cos_r;
    b_least_sin_r <= a_angle_least * a_sin_r;
  end

  // Sum and round half up
  assign cos_sum = (SUM_W'(b_cos_r) <<< ALIGN) - (SUM_W'(b_top_sin_r) <<< TOP_SHIFT)
      - (SUM_W'(b_mid_sin_r) <<< MID_SHIFT) - (SUM_W'(b_low_sin_r) <<< LOW_SHIFT)
      - SUM_W'(b_least_sin_r) + HALF;
  assign sin_sum = (SUM_W'(b_sin_r) <<< ALIGN) + (SUM_W'(b_top_cos_r) <<< TOP_SHIFT)
      + (SUM_W'(b_mid_cos_r) <<< MID_SHIFT) + (SUM_W'(b_low_cos_r) <<< LOW_SHIFT)
      + SUM_W'(b_least_cos_r) + HALF;

  always_ff @(posedge i_clk) begin
    c_cos_round_r <= (ROUND_W)'(cos_sum >>> OUT_SHIFT);
    c_sin_round_r <= (ROUND_W)'(sin_sum >>> OUT_SHIFT);
  end

  // Saturate
  assign o_cos = saturate(c_cos_round_r);
  assign o_sin = saturate(c_sin_round_r);

endmodule
