// Loop gain g(G, e): mantissa times error, then the signed power-of-two shift,
// five stages in all
module grd_loop_gain
  import grd_pkg::*;
  import grd_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_valid,
    input loop_gain_t               i_gain,
    input logic signed [DISC_W-1:0] i_err,

    output logic                     o_valid,
    output logic signed [RATE_W-1:0] o_value
);

  localparam int PRODUCT_W = GAIN_W + DISC_W;

  // Product, four stages
  logic        [           3:0] valid_r;
  logic        [ PRODUCT_W-1:0] product;
  logic signed [GAIN_EXP_W-1:0] exp_r         [4];
  logic                         value_valid_r;
  logic signed [    RATE_W-1:0] value_r;

  grd_loop_mul #(
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_mul (
      .i_clk    (i_clk),
      .i_a      (i_gain.mant),
      .i_b      (i_err),
      .o_product(product)
  );

  always_ff @(posedge i_clk) begin
    exp_r[0] <= i_gain.exp;
    exp_r[1] <= exp_r[0];
    exp_r[2] <= exp_r[1];
    exp_r[3] <= exp_r[2];
  end

  // Shift: left for a positive exponent, arithmetic right for a negative one
  logic signed [  RATE_W-1:0] product_wide;
  logic        [GAIN_EXP_W:0] right;

  assign product_wide = RATE_W'($signed(product));
  assign right        = -(GAIN_EXP_W + 1)'(exp_r[3]);

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      if (exp_r[3] >= 0) begin
        value_r <= product_wide <<< exp_r[3][GAIN_EXP_W-2:0];
      end else begin
        value_r <= product_wide >>> right;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      value_valid_r <= 1'b0;
    end else begin
      valid_r       <= {valid_r[2:0], i_valid};
      value_valid_r <= valid_r[3];
    end
  end

  assign o_valid = value_valid_r;
  assign o_value = value_r;

endmodule
