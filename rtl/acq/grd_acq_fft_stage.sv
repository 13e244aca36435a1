// One single-delay-feedback butterfly stage of the acquisition FFT
//
// During the first half of each block the input is stored and the stored
// differences of the previous block leave. During the second half the stored
// element and the input form the butterfly: the sum leaves at once and the
// difference is stored. Odd stages first turn the input by -j in the second
// half of each block of the stage before, the trivial twiddle of radix-2^2.
module grd_acq_fft_stage
  import grd_acq_pkg::*;
#(
    parameter  int POINTS = 2048,
    parameter  int STAGE  = 0,
    localparam int LOG2   = $clog2(POINTS),
    localparam int BLOCK  = POINTS >> STAGE,
    localparam int DELAY  = BLOCK / 2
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

  localparam int SUM_W = ACQ_D_W + 1;
  localparam int CNT_W = $clog2(DELAY + 1);
  localparam bit ROTATE = STAGE % 2 == 1;

  logic        [       LOG2-1:0] pos_r;
  logic        [       LOG2-1:0] pos;
  logic                          second;
  logic                          turn;
  logic        [ACQ_SCALE_W-1:0] mask_r;
  logic        [      CNT_W-1:0] count_r;
  logic                          start_r;
  logic signed [    ACQ_D_W-1:0] head_re;
  logic signed [    ACQ_D_W-1:0] head_im;
  logic signed [      SUM_W-1:0] b_re;
  logic signed [      SUM_W-1:0] b_im;
  logic signed [      SUM_W-1:0] sum_re;
  logic signed [      SUM_W-1:0] sum_im;
  logic signed [      SUM_W-1:0] diff_re;
  logic signed [      SUM_W-1:0] diff_im;
  logic signed [    ACQ_D_W-1:0] push_re;
  logic signed [    ACQ_D_W-1:0] push_im;
  logic signed [    ACQ_D_W-1:0] out_re_r;
  logic signed [    ACQ_D_W-1:0] out_im_r;
  logic                          scale;

  // Rounding of a butterfly output: halve with rounding when scaled, then
  // saturate
  function automatic logic signed [ACQ_D_W-1:0] fix(logic signed [SUM_W-1:0] v, logic halve);
    logic signed [SUM_W:0] rounded;
    logic signed [SUM_W:0] kept;
    rounded = (SUM_W + 1)'(v) + (SUM_W + 1)'(1);
    kept = halve ? rounded >>> 1 : (SUM_W + 1)'(v);
    if (kept > (SUM_W + 1)'(2 ** (ACQ_D_W - 1) - 1)) begin
      return ACQ_D_W'(2 ** (ACQ_D_W - 1) - 1);
    end else if (kept < -(SUM_W + 1)'(2 ** (ACQ_D_W - 1))) begin
      return ACQ_D_W'(-(2 ** (ACQ_D_W - 1)));
    end
    return ACQ_D_W'(kept);
  endfunction

  // Position in the transform, restarted by each start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
    end else begin
      pos_r <= pos + 1'b1;
    end
  end

  assign pos    = i_start ? '0 : pos_r;
  assign second = pos[LOG2-STAGE-1];
  assign turn   = ROTATE && pos[LOG2-STAGE];

  // Scale bit and mask of the transform under way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (i_start) begin
      mask_r <= i_mask;
    end
  end

  assign scale = mask_r[STAGE];

  // Butterfly, with the turned input one bit wider so -j of the most
  // negative value stays exact
  assign b_re = turn ? SUM_W'(i_im) : SUM_W'(i_re);
  assign b_im = turn ? -SUM_W'(i_re) : SUM_W'(i_im);

  assign sum_re = SUM_W'(head_re) + b_re;
  assign sum_im = SUM_W'(head_im) + b_im;
  assign diff_re = SUM_W'(head_re) - b_re;
  assign diff_im = SUM_W'(head_im) - b_im;

  assign push_re = second ? fix(diff_re, scale) : i_re;
  assign push_im = second ? fix(diff_im, scale) : i_im;

  grd_acq_delay #(
      .DELAY(DELAY),
      .WIDTH(2 * ACQ_D_W)
  ) u_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({push_re, push_im}),
      .o_data ({head_re, head_im})
  );

  always_ff @(posedge i_clk) begin
    out_re_r <= second ? fix(sum_re, scale) : head_re;
    out_im_r <= second ? fix(sum_im, scale) : head_im;
  end

  // Output start, DELAY + 1 cycles after the input start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      start_r <= 1'b0;
    end else begin
      start_r <= count_r == CNT_W'(1);
      if (i_start) begin
        count_r <= CNT_W'(DELAY);
      end else if (count_r != '0) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  assign o_start = start_r;
  assign o_mask  = mask_r;
  assign o_re    = out_re_r;
  assign o_im    = out_im_r;

  // Transforms are at least one block apart
  // verilog_format: off
  a_start_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> count_r == '0)
    else $error("%m: a transform started before the last one left the stage");
  // verilog_format: on

endmodule
