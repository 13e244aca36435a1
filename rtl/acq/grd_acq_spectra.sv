// Code spectrum cache, segment products and coherent sum of the acquisition
//
// A code transform leaving the FFT is written into its cache slot by bin. A
// data transform reads the code spectrum shifted by the whole-bin Doppler,
// multiplies, rounds, applies the segment sign and adds into the coherent sum,
// which is kept in output order as pairs of entries: a pair is read on a cycle
// of one parity and written back five cycles later, on the other, so the
// one-port RAM never sees two accesses in a cycle. The inverse transform reads
// the sum through its own port, when no data transform is being written.
// While the last segment is added, the magnitudes of the final sums are
// gathered into the block exponent of the inverse transform.
module grd_acq_spectra
  import grd_pkg::*;
  import grd_acq_pkg::*;
#(
    parameter  int FFT_POINTS = LARGE_FFT_POINTS,
    localparam int LOG2       = $clog2(FFT_POINTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [4:0] i_prod_shift,
    input logic       i_abort,

    // FFT output and its descriptor
    input logic                      i_fft_start,
    input logic signed [ACQ_D_W-1:0] i_fft_re,
    input logic signed [ACQ_D_W-1:0] i_fft_im,
    input logic                      i_desc_valid,
    input acq_pass_t                 i_desc,

    // Completion pulses
    output logic o_data_done,
    output logic o_code_done,

    // Block exponent of the finished coherent sum
    output logic [ACQ_EXP_W-1:0] o_exponent,

    // Coherent sum reads of the inverse transform
    input  logic                        i_sum_rd_en,
    input  logic        [     LOG2-2:0] i_sum_rd_addr,
    output logic signed [2*ACQ_Y_W-1:0] o_sum_rd_lo,
    output logic signed [2*ACQ_Y_W-1:0] o_sum_rd_hi
);

  localparam int CACHE_DEPTH = ACQ_SLOTS * FFT_POINTS;
  localparam int CACHE_ADDR_W = $clog2(CACHE_DEPTH);
  localparam int MUL_W = ACQ_D_W + ACQ_K_W;
  localparam int DOT_W = MUL_W + 1;
  localparam int P_W = DOT_W + 1;
  localparam int PAIR_W = 4 * ACQ_Y_W;
  localparam int MAG_W = ACQ_Y_W - 1;

  // Output window of the transform under way
  logic                           win_active_r;
  logic        [        LOG2-1:0] win_pos_r;
  acq_pass_t                      win_desc_r;
  logic                           win_valid;
  logic        [        LOG2-1:0] win_pos;
  acq_pass_e                      win_kind;

  // Stage A
  logic                           a_valid_r;
  acq_pass_e                      a_kind_r;
  logic        [        LOG2-1:0] a_pos_r;
  logic        [             2:0] a_slot_r;
  logic        [        LOG2-1:0] a_shift_r;
  logic                           a_first_r;
  logic                           a_negate_r;
  logic                           a_final_r;
  logic                           a_last_r;
  logic signed [     ACQ_D_W-1:0] a_re_r;
  logic signed [     ACQ_D_W-1:0] a_im_r;
  logic        [        LOG2-1:0] a_bin;

  // Cache access
  logic                           cache_en;
  logic                           cache_we;
  logic        [CACHE_ADDR_W-1:0] cache_addr;
  logic        [   2*ACQ_K_W-1:0] cache_wdata;
  logic        [   2*ACQ_K_W-1:0] cache_rdata;

  // Product pipeline of data transforms: stages B to E
  logic        [             5:0] data_r;
  logic        [             5:0] first_r;
  logic        [             5:0] last_r;
  logic        [             5:0] negate_r;
  logic        [             5:0] final_r;
  logic        [        LOG2-1:0] pos_r        [6];
  logic signed [     ACQ_D_W-1:0] b_re_r;
  logic signed [     ACQ_D_W-1:0] b_im_r;
  logic signed [     ACQ_K_W-1:0] k_re_r;
  logic signed [     ACQ_K_W-1:0] k_im_r;
  logic signed [     ACQ_D_W-1:0] c_re_r;
  logic signed [     ACQ_D_W-1:0] c_im_r;
  logic signed [       MUL_W-1:0] rr_r;
  logic signed [       MUL_W-1:0] ii_r;
  logic signed [       MUL_W-1:0] ir_r;
  logic signed [       MUL_W-1:0] ri_r;
  logic signed [       DOT_W-1:0] dot_re;
  logic signed [       DOT_W-1:0] dot_im;
  logic signed [         P_W-1:0] p_re_r;
  logic signed [         P_W-1:0] p_im_r;
  logic signed [           P_W:0] pn_re_r;
  logic signed [           P_W:0] pn_im_r;
  logic        [             4:0] shift_r;

  // Coherent sum
  logic        [      PAIR_W-1:0] sum_old_r;
  logic        [      PAIR_W-1:0] sum_old2_r;
  logic signed [     ACQ_Y_W-1:0] y_re;
  logic signed [     ACQ_Y_W-1:0] y_im;
  logic        [   2*ACQ_Y_W-1:0] y_lo_r;
  logic        [   2*ACQ_Y_W-1:0] y_hi_r;
  logic                           sum_rd;
  logic                           sum_wr;
  logic        [        LOG2-2:0] sum_wr_addr;
  logic                           sum_en;
  logic        [        LOG2-2:0] sum_addr;
  logic        [      PAIR_W-1:0] sum_rdata;
  logic                           data_done_r;
  logic        [             1:0] code_done_r;

  // Block exponent
  logic        [       MAG_W-1:0] mag_all_r;
  logic        [       MAG_W-1:0] mag_point;
  logic        [   ACQ_EXP_W-1:0] exponent_r;

  function automatic logic [LOG2-1:0] bitrev(logic [LOG2-1:0] t);
    for (int b = 0; b < LOG2; b++) begin
      bitrev[b] = t[LOG2-1-b];
    end
  endfunction

  function automatic logic signed [ACQ_K_W-1:0] sat12(logic signed [ACQ_D_W-1:0] v);
    if (v > ACQ_D_W'(2 ** (ACQ_K_W - 1) - 1)) return ACQ_K_W'(2 ** (ACQ_K_W - 1) - 1);
    if (v < -ACQ_D_W'(2 ** (ACQ_K_W - 1))) return ACQ_K_W'(-(2 ** (ACQ_K_W - 1)));
    return ACQ_K_W'(v);
  endfunction

  function automatic logic signed [ACQ_Y_W-1:0] sat20(logic signed [P_W:0] v);
    if (v > (P_W + 1)'(2 ** (ACQ_Y_W - 1) - 1)) return ACQ_Y_W'(2 ** (ACQ_Y_W - 1) - 1);
    if (v < -(P_W + 1)'(2 ** (ACQ_Y_W - 1))) return ACQ_Y_W'(-(2 ** (ACQ_Y_W - 1)));
    return ACQ_Y_W'(v);
  endfunction

  // rnd_Q(v) is ((v >>> (Q - 1)) + 1) >>> 1, and its negation is
  // (~(v >>> (Q - 1)) + 1) >>> 1, so the shift comes first and one add does
  // both the rounding and the sign
  function automatic logic signed [P_W:0] sign_round(logic signed [P_W-1:0] shifted, logic negate,
                                                     logic halve);
    logic signed [P_W:0] flipped;
    logic signed [P_W:0] sum;
    flipped = negate ? ~(P_W + 1)'(shifted) : (P_W + 1)'(shifted);
    sum     = flipped + (P_W + 1)'(halve || negate);
    return halve ? sum >>> 1 : sum;
  endfunction

  // Output window: the descriptor is taken with the first output
  assign win_valid = i_fft_start ? i_desc_valid : win_active_r;
  assign win_pos   = i_fft_start ? '0 : win_pos_r;
  assign win_kind  = i_fft_start ? i_desc.kind : win_desc_r.kind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      win_active_r <= 1'b0;
      win_pos_r    <= '0;
    end else begin
      if (i_fft_start) begin
        win_active_r <= i_desc_valid;
      end else if (win_pos_r == LOG2'(FFT_POINTS - 1)) begin
        win_active_r <= 1'b0;
      end
      win_pos_r <= win_pos + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fft_start) begin
      win_desc_r <= i_desc;
    end
  end

  // Stage A
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= win_valid && win_kind != PASS_INV;
    end
  end

  always_ff @(posedge i_clk) begin
    a_kind_r   <= win_kind;
    a_pos_r    <= win_pos;
    a_slot_r   <= i_fft_start ? i_desc.slot : win_desc_r.slot;
    a_shift_r  <= LOG2'(i_fft_start ? i_desc.bin_shift : win_desc_r.bin_shift);
    a_first_r  <= i_fft_start ? i_desc.first : win_desc_r.first;
    a_negate_r <= i_fft_start ? i_desc.negate : win_desc_r.negate;
    a_final_r  <= i_fft_start ? i_desc.last : win_desc_r.last;
    a_last_r   <= win_pos == LOG2'(FFT_POINTS - 1);
    a_re_r     <= i_fft_re;
    a_im_r     <= i_fft_im;
  end

  // Cache: a code transform writes its bin, a data transform reads the bin
  // shifted down by the whole-bin Doppler
  assign a_bin       = bitrev(a_pos_r);
  assign cache_en    = a_valid_r;
  assign cache_we    = a_kind_r == PASS_CODE;
  assign cache_addr  = CACHE_ADDR_W'({a_slot_r, cache_we ? a_bin : a_bin - a_shift_r});
  assign cache_wdata = {sat12(a_re_r), sat12(a_im_r)};

  grd_ram_1rw #(
      .WIDTH(2 * ACQ_K_W),
      .DEPTH(CACHE_DEPTH)
  ) u_cache (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && cache_en),
      .i_we   (cache_we),
      .i_addr (cache_addr),
      .i_wdata(cache_wdata),
      .o_rdata(cache_rdata)
  );

  // Stages B to E of a data transform: product, rounding, sign
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      data_r <= '0;
    end else begin
      data_r <= {data_r[4:0], a_valid_r && a_kind_r == PASS_DATA};
    end
  end

  always_ff @(posedge i_clk) begin
    pos_r[0]    <= a_pos_r;
    first_r[0]  <= a_first_r;
    last_r[0]   <= a_last_r;
    negate_r[0] <= a_negate_r;
    final_r[0]  <= a_final_r;
    for (int k = 1; k < 6; k++) begin
      pos_r[k]    <= pos_r[k-1];
      first_r[k]  <= first_r[k-1];
      last_r[k]   <= last_r[k-1];
      negate_r[k] <= negate_r[k-1];
      final_r[k]  <= final_r[k-1];
    end
    b_re_r <= a_re_r;
    b_im_r <= a_im_r;
    c_re_r <= b_re_r;
    c_im_r <= b_im_r;
  end

  // The cache word is registered before the multiply, past the macro row
  // select
  always_ff @(posedge i_clk) begin
    k_re_r <= cache_rdata[2*ACQ_K_W-1:ACQ_K_W];
    k_im_r <= cache_rdata[ACQ_K_W-1:0];
  end

  // D conj(K)
  always_ff @(posedge i_clk) begin
    rr_r <= MUL_W'(c_re_r) * MUL_W'(k_re_r);
    ii_r <= MUL_W'(c_im_r) * MUL_W'(k_im_r);
    ir_r <= MUL_W'(c_im_r) * MUL_W'(k_re_r);
    ri_r <= MUL_W'(c_re_r) * MUL_W'(k_im_r);
  end

  assign dot_re = DOT_W'(rr_r) + DOT_W'(ii_r);
  assign dot_im = DOT_W'(ir_r) - DOT_W'(ri_r);

  always_ff @(posedge i_clk) begin
    shift_r <= i_prod_shift;
    p_re_r  <= P_W'(dot_re) >>> (shift_r == '0 ? 5'd0 : shift_r - 1'b1);
    p_im_r  <= P_W'(dot_im) >>> (shift_r == '0 ? 5'd0 : shift_r - 1'b1);
    pn_re_r <= sign_round(p_re_r, negate_r[3], shift_r != '0);
    pn_im_r <= sign_round(p_im_r, negate_r[3], shift_r != '0);
  end

  // Coherent sum: read the pair on an odd cycle, add both entries, write the
  // pair back on an even cycle five cycles later
  assign sum_rd = data_r[1] && !pos_r[1][0] && !first_r[1];
  assign sum_wr = data_r[5] && pos_r[5][0];
  assign sum_wr_addr = pos_r[5][LOG2-1:1];

  always_ff @(posedge i_clk) begin
    sum_old_r  <= sum_rdata;
    sum_old2_r <= sum_old_r;
  end

  always_comb begin
    logic signed [ACQ_Y_W-1:0] old_re;
    logic signed [ACQ_Y_W-1:0] old_im;
    if (!pos_r[4][0]) begin
      old_re = sum_old2_r[2*ACQ_Y_W-1:ACQ_Y_W];
      old_im = sum_old2_r[ACQ_Y_W-1:0];
    end else begin
      old_re = sum_old2_r[PAIR_W-1:3*ACQ_Y_W];
      old_im = sum_old2_r[3*ACQ_Y_W-1:2*ACQ_Y_W];
    end
    if (first_r[4]) begin
      old_re = '0;
      old_im = '0;
    end
    y_re = sat20((P_W + 1)'(old_re) + pn_re_r);
    y_im = sat20((P_W + 1)'(old_im) + pn_im_r);
  end

  always_ff @(posedge i_clk) begin
    if (!pos_r[4][0]) begin
      y_lo_r <= {y_re, y_im};
    end else begin
      y_hi_r <= {y_re, y_im};
    end
  end

  assign sum_en   = sum_rd || sum_wr || i_sum_rd_en;
  assign sum_addr = sum_wr ? sum_wr_addr : sum_rd ? pos_r[1][LOG2-1:1] : i_sum_rd_addr;

  grd_ram_1rw #(
      .WIDTH(PAIR_W),
      .DEPTH(FFT_POINTS / 2)
  ) u_sum (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && sum_en),
      .i_we   (sum_wr),
      .i_addr (sum_addr),
      .i_wdata({y_hi_r, y_lo_r}),
      .o_rdata(sum_rdata)
  );

  assign o_sum_rd_lo = sum_rdata[2*ACQ_Y_W-1:0];
  assign o_sum_rd_hi = sum_rdata[PAIR_W-1:2*ACQ_Y_W];

  // Block exponent: the OR of the final sums' magnitudes has the bit length
  // of the largest one. A negative component counts as its one's complement.
  function automatic logic [MAG_W-1:0] magnitude(logic signed [ACQ_Y_W-1:0] v);
    return v[ACQ_Y_W-1] ? ~v[MAG_W-1:0] : v[MAG_W-1:0];
  endfunction

  assign mag_point = magnitude(y_re) | magnitude(y_im);

  always_ff @(posedge i_clk) begin
    if (data_r[4] && final_r[4]) begin
      mag_all_r <= pos_r[4] == '0 ? mag_point : mag_all_r | mag_point;
    end
  end

  always_ff @(posedge i_clk) begin
    exponent_r <= '0;
    for (int b = ACQ_INV_IN_BITS; b < MAG_W; b++) begin
      if (mag_all_r[b]) begin
        exponent_r <= ACQ_EXP_W'(b - ACQ_INV_IN_BITS + 1);
      end
    end
  end

  assign o_exponent = exponent_r;

  // Completion of the last write of each transform
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      data_done_r <= '0;
      code_done_r <= '0;
    end else begin
      data_done_r <= sum_wr && last_r[5];
      code_done_r <= {code_done_r[0], a_valid_r && a_kind_r == PASS_CODE && a_last_r};
    end
  end

  assign o_data_done = data_done_r;
  assign o_code_done = code_done_r[1];

  logic unused_desc;
  assign unused_desc = ^win_desc_r;

  // Checks
  // verilog_format: off
  a_sum_one_access: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({sum_rd, sum_wr, i_sum_rd_en}))
    else $error("%m: two accesses of the coherent sum in one cycle");
  a_desc_with_output: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fft_start && !i_desc_valid |-> !win_active_r)
    else $error("%m: transform output with no descriptor while a window is open");
  // verilog_format: on

endmodule
