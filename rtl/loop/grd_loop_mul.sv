// 16 x 16 multiply over four stages from 8 x 8 products
//
// The operands are registered, the four byte products formed, the products
// of each byte of b summed, and the two sums added. Every register loads every
// cycle, so the product of the operands given in cycle t is read in cycle
// t + 4. We build it from byte products because one 16 x 16 array with its
// carry chain does not close at 2.5 ns in our synthesis.
module grd_loop_mul #(
    parameter bit A_SIGNED = 1'b1,
    parameter bit B_SIGNED = 1'b1
) (
    input logic i_clk,

    input  logic [15:0] i_a,
    input  logic [15:0] i_b,
    output logic [31:0] o_product
);

  localparam int BYTE_W = 8;
  localparam int PART_W = 2 * BYTE_W + 2;
  localparam int SUM_W = 3 * BYTE_W + 2;

  // Operands, with the top byte of a signed operand sign-extended
  logic [15:0] a_r;
  logic [15:0] b_r;
  logic signed [BYTE_W:0] a_low;
  logic signed [BYTE_W:0] a_high;
  logic signed [BYTE_W:0] b_low;
  logic signed [BYTE_W:0] b_high;

  assign a_low  = {1'b0, a_r[7:0]};
  assign a_high = {A_SIGNED && a_r[15], a_r[15:8]};
  assign b_low  = {1'b0, b_r[7:0]};
  assign b_high = {B_SIGNED && b_r[15], b_r[15:8]};

  // Byte products, their sums per byte of b, and the product
  logic signed [PART_W-1:0] low_low_r;
  logic signed [PART_W-1:0] high_low_r;
  logic signed [PART_W-1:0] low_high_r;
  logic signed [PART_W-1:0] high_high_r;
  logic signed [ SUM_W-1:0] by_low_r;
  logic signed [ SUM_W-1:0] by_high_r;
  logic        [      31:0] product_r;

  always_ff @(posedge i_clk) begin
    a_r         <= i_a;
    b_r         <= i_b;
    low_low_r   <= a_low * b_low;
    high_low_r  <= a_high * b_low;
    low_high_r  <= a_low * b_high;
    high_high_r <= a_high * b_high;
    by_low_r    <= SUM_W'(low_low_r) + (SUM_W'(high_low_r) <<< BYTE_W);
    by_high_r   <= SUM_W'(low_high_r) + (SUM_W'(high_high_r) <<< BYTE_W);
    product_r   <= 32'(by_low_r) + (32'(by_high_r) << BYTE_W);
  end

  assign o_product = product_r;

endmodule
