// Twiddle multiplier after an odd stage of the acquisition FFT
//
// The element at position b1 B/2 + b2 B/4 + r of a block of B points is
// multiplied by exp(-2 pi j r (b1 + 2 b2) / B). The exponent is folded onto
// the octant table, looked up and unfolded over three cycles while the data
// waits. The complex product takes four more, built from byte products.
module grd_acq_fft_twiddle
  import grd_acq_pkg::*;
#(
    parameter  int BLOCK   = 8,
    localparam int LOG2    = $clog2(BLOCK),
    localparam int INDEX_W = $clog2(BLOCK / 8 + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic        [ACQ_SCALE_W-1:0] i_mask,
    input  logic signed [    ACQ_D_W-1:0] i_re,
    input  logic signed [    ACQ_D_W-1:0] i_im,
    output logic                          o_start,
    output logic        [ACQ_SCALE_W-1:0] o_mask,
    output logic signed [    ACQ_D_W-1:0] o_re,
    output logic signed [    ACQ_D_W-1:0] o_im
);

  localparam int LATENCY = 8;
  localparam int PP_W = 18;
  localparam int MUL_W = 2 * ACQ_D_W;
  localparam int ACC_W = MUL_W + 1;
  localparam int QUARTER = BLOCK / 4;
  localparam int EIGHTH = BLOCK / 8;

  logic        [       LOG2-1:0] pos_r;
  logic        [       LOG2-1:0] pos;
  logic        [       LOG2-3:0] r;
  logic        [            1:0] quad_mul;
  logic        [       LOG2-1:0] product;
  logic        [       LOG2-1:0] exp_r;
  logic        [       LOG2-3:0] rest;
  logic                          upper;
  logic        [    INDEX_W-1:0] index_r;
  logic        [            1:0] quad_r;
  logic        [            1:0] quad2_r;
  logic                          upper_r;
  logic        [           14:0] rom_cos;
  logic        [           14:0] rom_sin;
  logic        [           14:0] cos0_r;
  logic        [           14:0] sin0_r;
  logic signed [   ACQ_TW_W-1:0] c0;
  logic signed [   ACQ_TW_W-1:0] s0;
  logic signed [   ACQ_TW_W-1:0] tw_cos;
  logic signed [   ACQ_TW_W-1:0] tw_sin;
  logic        [    ACQ_D_W-1:0] op_data_r[      4];
  logic        [   ACQ_TW_W-1:0] op_tw_r  [      4];
  logic signed [       PP_W-1:0] pp_hh_r  [      4];
  logic signed [       PP_W-1:0] pp_hl_r  [      4];
  logic signed [       PP_W-1:0] pp_lh_r  [      4];
  logic signed [       PP_W-1:0] pp_ll_r  [      4];
  logic signed [       PP_W-1:0] hh_r     [      4];
  logic signed [       PP_W-1:0] ll_r     [      4];
  logic signed [         PP_W:0] mid_r    [      4];
  logic signed [      MUL_W-1:0] product_r[      4];
  logic signed [    ACQ_D_W-1:0] re_r     [      3];
  logic signed [    ACQ_D_W-1:0] im_r     [      3];
  logic signed [      ACC_W-1:0] sum_re;
  logic signed [      ACC_W-1:0] sum_im;
  logic signed [    ACQ_D_W-1:0] out_re_r;
  logic signed [    ACQ_D_W-1:0] out_im_r;
  logic        [    LATENCY-1:0] start_r;
  logic        [ACQ_SCALE_W-1:0] mask_r   [LATENCY];

  function automatic logic signed [ACQ_D_W-1:0] round_sat(logic signed [ACC_W-1:0] v);
    logic signed [ACC_W-1:0] shifted;
    shifted = (v + ACC_W'(2 ** (ACQ_TW_FRAC - 1))) >>> ACQ_TW_FRAC;
    if (shifted > ACC_W'(2 ** (ACQ_D_W - 1) - 1)) begin
      return ACQ_D_W'(2 ** (ACQ_D_W - 1) - 1);
    end else if (shifted < -ACC_W'(2 ** (ACQ_D_W - 1))) begin
      return ACQ_D_W'(-(2 ** (ACQ_D_W - 1)));
    end
    return ACQ_D_W'(shifted);
  endfunction

  // Position in the block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
    end else begin
      pos_r <= pos + 1'b1;
    end
  end

  assign pos      = i_start ? '0 : pos_r;

  // Exponent r (b1 + 2 b2) modulo the block
  assign r        = pos[LOG2-3:0];
  assign quad_mul = {pos[LOG2-2], pos[LOG2-1]};
  assign product  = LOG2'(r) * LOG2'(quad_mul);

  always_ff @(posedge i_clk) begin
    exp_r <= product;
  end

  // Fold onto the first octant
  assign rest  = exp_r[LOG2-3:0];
  assign upper = int'(rest) > EIGHTH;

  always_ff @(posedge i_clk) begin
    index_r <= INDEX_W'(upper ? (LOG2 - 2)'(QUARTER) - rest : rest);
    quad_r  <= exp_r[LOG2-1:LOG2-2];
    upper_r <= upper;
  end

  grd_acq_twiddle_rom #(
      .BLOCK(BLOCK)
  ) u_rom (
      .i_index(index_r),
      .o_cos  (rom_cos),
      .o_sin  (rom_sin)
  );

  always_ff @(posedge i_clk) begin
    cos0_r  <= upper_r ? rom_sin : rom_cos;
    sin0_r  <= upper_r ? rom_cos : rom_sin;
    quad2_r <= quad_r;
  end

  // Unfold the quadrant
  assign c0 = ACQ_TW_W'(cos0_r);
  assign s0 = ACQ_TW_W'(sin0_r);

  // Unfolded twiddle
  always_comb begin
    case (quad2_r)
      2'd0: begin
        tw_cos = c0;
        tw_sin = s0;
      end
      2'd1: begin
        tw_cos = -s0;
        tw_sin = c0;
      end
      2'd2: begin
        tw_cos = -c0;
        tw_sin = -s0;
      end
      default: begin
        tw_cos = s0;
        tw_sin = -c0;
      end
    endcase
  end

  // Data waits for its twiddle
  always_ff @(posedge i_clk) begin
    re_r[0] <= i_re;
    im_r[0] <= i_im;
    for (int k = 1; k < 3; k++) begin
      re_r[k] <= re_r[k-1];
      im_r[k] <= im_r[k-1];
    end
  end

  // The four products a c, b s, b c and a s, each from four byte products. A
  // whole 16 x 16 product, or even a 16 x 8 one, misses the clock here.
  function automatic logic signed [PP_W-1:0] byte_product(logic [7:0] x, logic x_signed,
                                                          logic [7:0] y, logic y_signed);
    return PP_W'($signed({x_signed & x[7], x})) * PP_W'($signed({y_signed & y[7], y}));
  endfunction

  always_ff @(posedge i_clk) begin
    op_data_r[0] <= re_r[2];
    op_data_r[1] <= im_r[2];
    op_data_r[2] <= im_r[2];
    op_data_r[3] <= re_r[2];
    op_tw_r[0]   <= tw_cos;
    op_tw_r[1]   <= tw_sin;
    op_tw_r[2]   <= tw_cos;
    op_tw_r[3]   <= tw_sin;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      pp_hh_r[k] <= byte_product(op_data_r[k][15:8], 1'b1, op_tw_r[k][15:8], 1'b1);
      pp_hl_r[k] <= byte_product(op_data_r[k][15:8], 1'b1, op_tw_r[k][7:0], 1'b0);
      pp_lh_r[k] <= byte_product(op_data_r[k][7:0], 1'b0, op_tw_r[k][15:8], 1'b1);
      pp_ll_r[k] <= byte_product(op_data_r[k][7:0], 1'b0, op_tw_r[k][7:0], 1'b0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      mid_r[k] <= (PP_W + 1)'(pp_hl_r[k]) + (PP_W + 1)'(pp_lh_r[k]);
      hh_r[k]  <= pp_hh_r[k];
      ll_r[k]  <= pp_ll_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      product_r[k] <= (MUL_W'(hh_r[k]) <<< 16) + (MUL_W'(mid_r[k]) <<< 8) + MUL_W'(ll_r[k]);
    end
  end

  assign sum_re = ACC_W'(product_r[0]) + ACC_W'(product_r[1]);
  assign sum_im = ACC_W'(product_r[2]) - ACC_W'(product_r[3]);

  always_ff @(posedge i_clk) begin
    out_re_r <= round_sat(sum_re);
    out_im_r <= round_sat(sum_im);
  end

  // Start and mask follow the data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= '0;
    end else begin
      start_r <= {start_r[LATENCY-2:0], i_start};
    end
  end

  always_ff @(posedge i_clk) begin
    mask_r[0] <= i_mask;
    for (int k = 1; k < LATENCY; k++) begin
      mask_r[k] <= mask_r[k-1];
    end
  end

  assign o_start = start_r[LATENCY-1];
  assign o_mask  = mask_r[LATENCY-1];
  assign o_re    = out_re_r;
  assign o_im    = out_im_r;

  if (BLOCK < 8) begin : g_bad_block
    $error("grd_acq_fft_twiddle: BLOCK must be at least 8");
  end

endmodule
