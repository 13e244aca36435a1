// Radix-2^2 single-delay-feedback FFT of the acquisition engine
//
// One point enters per cycle in natural order and one leaves per cycle in
// bit-reversed order. Each transform is marked by a start pulse on its first
// point and carries its own scale mask, so forward data, code and inverse
// transforms can follow each other with or without gaps. Every odd stage is
// followed by a twiddle multiplier; with an odd number of stages the last one
// stands alone.
module grd_acq_fft
  import grd_acq_pkg::*;
#(
    parameter  int POINTS = 2048,
    localparam int LOG2   = $clog2(POINTS)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic        [ACQ_SCALE_W-1:0] i_mask,
    input  logic signed [    ACQ_D_W-1:0] i_re,
    input  logic signed [    ACQ_D_W-1:0] i_im,
    output logic                          o_start,
    output logic signed [    ACQ_D_W-1:0] o_re,
    output logic signed [    ACQ_D_W-1:0] o_im
);

  // Links between stages: index s is the input of stage s
  logic                          start[LOG2+1];
  logic        [ACQ_SCALE_W-1:0] mask [LOG2+1];
  logic signed [    ACQ_D_W-1:0] re   [LOG2+1];
  logic signed [    ACQ_D_W-1:0] im   [LOG2+1];

  // Input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start[0] <= 1'b0;
    end else begin
      start[0] <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    mask[0] <= i_mask;
    re[0]   <= i_re;
    im[0]   <= i_im;
  end

  for (genvar s = 0; s < LOG2; s++) begin : g_stage
    logic                          bf_start;
    logic        [ACQ_SCALE_W-1:0] bf_mask;
    logic signed [    ACQ_D_W-1:0] bf_re;
    logic signed [    ACQ_D_W-1:0] bf_im;

    grd_acq_fft_stage #(
        .POINTS(POINTS),
        .STAGE (s)
    ) u_butterfly (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_start(start[s]),
        .i_mask (mask[s]),
        .i_re   (re[s]),
        .i_im   (im[s]),
        .o_start(bf_start),
        .o_mask (bf_mask),
        .o_re   (bf_re),
        .o_im   (bf_im)
    );

    if (s % 2 == 1) begin : g_twiddle
      grd_acq_fft_twiddle #(
          .BLOCK(POINTS >> (s - 1))
      ) u_twiddle (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_start(bf_start),
          .i_mask (bf_mask),
          .i_re   (bf_re),
          .i_im   (bf_im),
          .o_start(start[s+1]),
          .o_mask (mask[s+1]),
          .o_re   (re[s+1]),
          .o_im   (im[s+1])
      );
    end else begin : g_direct
      assign start[s+1] = bf_start;
      assign mask[s+1]  = bf_mask;
      assign re[s+1]    = bf_re;
      assign im[s+1]    = bf_im;
    end
  end

  assign o_start = start[LOG2];
  assign o_re    = re[LOG2];
  assign o_im    = im[LOG2];

  logic unused_mask;
  assign unused_mask = ^mask[LOG2];

  if (LOG2 % 2 != 1 || POINTS != 2 ** LOG2) begin : g_bad_points
    $error("grd_acq_fft: POINTS must be an odd power of two");
  end

endmodule
