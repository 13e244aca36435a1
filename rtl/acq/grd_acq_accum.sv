// Power and non-coherent accumulation of the acquisition engine
//
// Each inverse transform leaves the lags of its window in bit-reversed order,
// valid lags on even positions only. The power of a valid lag, shifted back
// by twice the block exponent, is added into its accumulator, read on an odd
// cycle and written three cycles later on an even one, so the one-port RAM is
// never asked twice. The last period's sums are the final cells of the row
// and go to the peak search. Once the row is written, the side lags of a best
// peak from this row are read back, and then the noise-floor band of every
// peak list entry from this row.
module grd_acq_accum
  import grd_pkg::*;
  import grd_acq_pkg::*;
#(
    parameter  int FFT_POINTS = LARGE_FFT_POINTS,
    localparam int LOG2       = $clog2(FFT_POINTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input acq_req_t i_req,
    input logic     i_abort,

    // FFT output and its descriptor
    input logic                      i_fft_start,
    input logic signed [ACQ_D_W-1:0] i_fft_re,
    input logic signed [ACQ_D_W-1:0] i_fft_im,
    input logic                      i_desc_valid,
    input acq_pass_t                 i_desc,

    // Final cells
    output logic      o_cell_valid,
    output acq_cell_t o_cell,

    // Peak list
    input acq_peak_t [3:0] i_peaks,

    // Band of an entry from the row
    output logic                        o_band_valid,
    output logic [                 1:0] o_band_entry,
    output logic [      ACQ_BAND_W-1:0] o_band_sum,
    output logic [ACQ_BAND_CELLS_W-1:0] o_band_cells,

    // Row end and the side lags of the best peak
    output logic                 o_row_done,
    output logic                 o_side_tested,
    output logic [ACQ_ACC_W-1:0] o_side_minus,
    output logic [ACQ_ACC_W-1:0] o_side_plus
);

  localparam int LAGS = FFT_POINTS / 2;
  localparam int LAG_W = LOG2 - 1;
  localparam int SQ_W = 2 * ACQ_D_W;
  localparam int SIDE_WAIT = 10;
  localparam int ACC_LO_W = ACQ_ACC_W / 2;
  localparam int ACC_HI_W = ACQ_ACC_W - ACC_LO_W;

  typedef enum logic [2:0] {
    ROW_IDLE,
    ROW_WAIT,
    ROW_MINUS,
    ROW_PLUS,
    ROW_TAKE,
    ROW_BAND,
    ROW_DONE
  } row_state_e;

  // Output window
  logic                        win_active_r;
  logic        [     LOG2-1:0] win_pos_r;
  acq_pass_t                   win_desc_r;
  logic                        win_valid;
  logic        [     LOG2-1:0] win_pos;
  acq_pass_t                   win_desc;
  logic                        win_end;

  // Pipeline
  logic                        a_valid_r;
  logic        [    LAG_W-1:0] a_lag_r;
  logic                        a_first_r;
  logic                        a_last_r;
  logic        [ACQ_WIN_W-1:0] a_window_r;
  logic        [ACQ_EXP_W-1:0] a_exp_r;
  logic signed [ACQ_DOP_W-1:0] a_dop_r;
  logic signed [  ACQ_D_W-1:0] a_re_r;
  logic signed [  ACQ_D_W-1:0] a_im_r;
  logic                        b_valid_r;
  logic        [    LAG_W-1:0] b_lag_r;
  logic                        b_first_r;
  logic                        b_last_r;
  logic        [ACQ_WIN_W-1:0] b_window_r;
  logic        [ACQ_EXP_W-1:0] b_exp_r;
  logic signed [ACQ_DOP_W-1:0] b_dop_r;
  logic        [     SQ_W-1:0] b_re2_r;
  logic        [     SQ_W-1:0] b_im2_r;
  logic                        c_valid_r;
  logic        [    LAG_W-1:0] c_lag_r;
  logic                        c_first_r;
  logic                        c_last_r;
  logic        [  ACQ_S_W-1:0] c_tau_r;
  logic signed [ACQ_DOP_W-1:0] c_dop_r;
  logic        [ACQ_EXP_W-1:0] c_exp_r;
  logic        [ACQ_POW_W-1:0] c_pow_r;
  logic                        d_valid_r;
  logic        [    LAG_W-1:0] d_lag_r;
  logic                        d_last_r;
  logic        [  ACQ_S_W-1:0] d_tau_r;
  logic signed [ACQ_DOP_W-1:0] d_dop_r;
  logic        [ACQ_ACC_W-1:0] d_pow_r;
  logic                        d_first_r;
  logic                        e_valid_r;
  logic                        e_last_r;
  logic        [  ACQ_S_W-1:0] e_tau_r;
  logic signed [ACQ_DOP_W-1:0] e_dop_r;
  logic        [    LAG_W-1:0] e_lag_r;
  logic        [ ACC_LO_W-1:0] e_low_r;
  logic                        e_carry_r;
  logic        [ ACC_HI_W-1:0] e_old_high_r;
  logic        [ ACC_HI_W-1:0] e_pow_high_r;
  logic                        f_valid_r;
  logic                        f_last_r;
  logic        [  ACQ_S_W-1:0] f_tau_r;
  logic signed [ACQ_DOP_W-1:0] f_dop_r;
  logic        [    LAG_W-1:0] f_lag_r;
  logic        [ACQ_ACC_W-1:0] f_acc_r;

  // Accumulator RAM
  logic                        acc_en;
  logic                        acc_we;
  logic        [    LAG_W-1:0] acc_addr;
  logic        [ACQ_ACC_W-1:0] acc_rdata;

  // Row end
  row_state_e                  row_state_r;
  logic        [          3:0] row_wait_r;
  logic                        row_last_r;
  logic        [ACQ_WIN_W-1:0] row_window_r;
  logic                        best_in_row;
  logic                        side_cfg;
  logic        [    LAG_W-1:0] side_distance;
  logic        [    LAG_W-1:0] best_lag;
  logic                        side_in_range;
  logic                        tested_r;
  logic        [ACQ_ACC_W-1:0] minus_r;
  logic        [ACQ_ACC_W-1:0] plus_r;
  logic        [ACQ_ACC_W-1:0] side_minus_r;
  logic        [ACQ_ACC_W-1:0] side_plus_r;
  logic                        side_tested_r;
  logic                        side_valid_r;
  logic                        row_done_r;

  // Band pass
  logic                        band_run;
  logic                        band_last;
  logic                        band_read;
  logic        [    LAG_W-1:0] band_read_lag;


  function automatic logic [LOG2-1:0] bitrev(logic [LOG2-1:0] t);
    for (int b = 0; b < LOG2; b++) begin
      bitrev[b] = t[LOG2-1-b];
    end
  endfunction

  // Output window of an inverse transform
  assign win_valid = i_fft_start ? i_desc_valid && i_desc.kind == PASS_INV : win_active_r;
  assign win_pos   = i_fft_start ? '0 : win_pos_r;
  assign win_desc  = i_fft_start ? i_desc : win_desc_r;
  assign win_end   = win_valid && win_pos == LOG2'(FFT_POINTS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      win_active_r <= 1'b0;
      win_pos_r    <= '0;
    end else begin
      if (i_fft_start) begin
        win_active_r <= i_desc_valid && i_desc.kind == PASS_INV;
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

  // Stage A: valid lags are the even positions
  logic [LOG2-1:0] lag_full;
  assign lag_full = bitrev(win_pos);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= win_valid && !win_pos[0];
    end
  end

  always_ff @(posedge i_clk) begin
    a_lag_r    <= lag_full[LAG_W-1:0];
    a_first_r  <= win_desc.period_first;
    a_last_r   <= win_desc.period_last;
    a_window_r <= win_desc.window;
    a_exp_r    <= win_desc.exponent;
    a_dop_r    <= win_desc.dop;
    a_re_r     <= i_fft_re;
    a_im_r     <= i_fft_im;
  end

  // Stage B: squares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_lag_r    <= a_lag_r;
    b_first_r  <= a_first_r;
    b_last_r   <= a_last_r;
    b_window_r <= a_window_r;
    b_exp_r    <= a_exp_r;
    b_dop_r    <= a_dop_r;
    b_re2_r    <= SQ_W'(a_re_r * a_re_r);
    b_im2_r    <= SQ_W'(a_im_r * a_im_r);
  end

  // Stage C: power, and the accumulator read on this odd cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_lag_r   <= b_lag_r;
    c_first_r <= b_first_r;
    c_last_r  <= b_last_r;
    c_dop_r   <= b_dop_r;
    c_exp_r   <= b_exp_r;
    c_tau_r   <= ACQ_S_W'((ACQ_S_W'(b_window_r) << LAG_W) + ACQ_S_W'(b_lag_r));
    c_pow_r   <= ACQ_POW_W'(b_re2_r + b_im2_r);
  end

  // Stage D: the read data arrives, and the power goes back to the common
  // scale
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d_lag_r   <= c_lag_r;
    d_first_r <= c_first_r;
    d_last_r  <= c_last_r;
    d_dop_r   <= c_dop_r;
    d_tau_r   <= c_tau_r;
    d_pow_r   <= ACQ_ACC_W'(c_pow_r) << {c_exp_r, 1'b0};
  end

  // Stage E: low half of the new sum. Stage F: high half, written back on the
  // even cycle. The 45-bit add is split because the read data arrives late in
  // its cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      e_valid_r <= 1'b0;
      f_valid_r <= 1'b0;
    end else begin
      e_valid_r <= d_valid_r;
      f_valid_r <= e_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [ACQ_ACC_W-1:0] old;
    old = d_first_r ? '0 : acc_rdata;
    e_lag_r <= d_lag_r;
    e_last_r <= d_last_r;
    e_dop_r <= d_dop_r;
    e_tau_r <= d_tau_r;
    {e_carry_r, e_low_r} <= (ACC_LO_W + 1)'(old[ACC_LO_W-1:0])
        + (ACC_LO_W + 1)'(d_pow_r[ACC_LO_W-1:0]);
    e_old_high_r <= old[ACQ_ACC_W-1:ACC_LO_W];
    e_pow_high_r <= d_pow_r[ACQ_ACC_W-1:ACC_LO_W];
    f_lag_r <= e_lag_r;
    f_last_r <= e_last_r;
    f_dop_r <= e_dop_r;
    f_tau_r <= e_tau_r;
    f_acc_r <= {e_old_high_r + e_pow_high_r + ACC_HI_W'(e_carry_r), e_low_r};
  end

  // Final cells of the row, code phases below one period only
  assign o_cell_valid = f_valid_r && f_last_r && f_tau_r < i_req.s_len;
  assign o_cell.tau   = f_tau_r;
  assign o_cell.lag   = 13'(f_lag_r);
  assign o_cell.dop   = f_dop_r;
  assign o_cell.power = f_acc_r;

  // Side lags of the best peak: one sub-chip either side, for BOC ratios 1, 2
  // and 4 that divide the samples per chip
  always_comb begin
    side_cfg      = 1'b0;
    side_distance = '0;
    case (i_req.boc_ratio)
      5'd1: begin
        side_cfg      = 1'b1;
        side_distance = LAG_W'(1) << i_req.spc_log2;
      end
      5'd2: begin
        side_cfg      = i_req.spc_log2 >= 2'd1;
        side_distance = LAG_W'(1) << (i_req.spc_log2 - 2'd1);
      end
      5'd4: begin
        side_cfg      = i_req.spc_log2 == 2'd2;
        side_distance = LAG_W'(1);
      end
      default: ;
    endcase
  end

  assign best_lag = i_peaks[0].lag[LAG_W-1:0];
  assign best_in_row = i_peaks[0].valid && i_peaks[0].fresh;
  assign side_in_range = best_lag >= side_distance
      && LAG_W'(best_lag) <= LAG_W'(LAGS - 1) - side_distance;

  // Row end sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      row_state_r  <= ROW_IDLE;
      row_done_r   <= 1'b0;
      side_valid_r <= 1'b0;
    end else begin
      row_done_r   <= 1'b0;
      side_valid_r <= 1'b0;
      case (row_state_r)
        ROW_IDLE: begin
          if (win_end) begin
            row_state_r <= ROW_WAIT;
          end
        end
        ROW_WAIT: begin
          if (row_wait_r == '0) begin
            if (!row_last_r) begin
              row_state_r <= ROW_IDLE;
            end else if (best_in_row) begin
              row_state_r <= ROW_MINUS;
            end else begin
              row_state_r <= ROW_BAND;
            end
          end
        end
        ROW_MINUS: row_state_r <= ROW_PLUS;
        ROW_PLUS:  row_state_r <= ROW_TAKE;
        ROW_TAKE: begin
          row_state_r  <= ROW_BAND;
          side_valid_r <= 1'b1;
        end
        ROW_BAND: begin
          if (band_last) begin
            row_state_r <= ROW_DONE;
          end
        end
        default: begin
          row_state_r <= ROW_IDLE;
          row_done_r  <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (win_end) begin
      row_wait_r   <= 4'(SIDE_WAIT);
      row_last_r   <= win_desc.period_last;
      row_window_r <= win_desc.window;
    end else if (row_wait_r != '0) begin
      row_wait_r <= row_wait_r - 1'b1;
    end
    if (row_state_r == ROW_MINUS) begin
      tested_r <= side_cfg && side_in_range;
    end
    if (row_state_r == ROW_PLUS) begin
      minus_r <= acc_rdata;
    end
    if (row_state_r == ROW_TAKE) begin
      plus_r <= acc_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_tested_r <= 1'b0;
      side_minus_r  <= '0;
      side_plus_r   <= '0;
    end else if (side_valid_r) begin
      side_tested_r <= tested_r;
      side_minus_r  <= tested_r ? minus_r : '0;
      side_plus_r   <= tested_r ? plus_r : '0;
    end
  end

  // Noise-floor bands of the entries from the row
  assign band_run = row_state_r == ROW_BAND;

  grd_acq_band #(
      .FFT_POINTS(FFT_POINTS)
  ) u_band (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req       (i_req),
      .i_abort     (i_abort),
      .i_run       (band_run),
      .i_window    (row_window_r),
      .i_peaks     (i_peaks),
      .o_last      (band_last),
      .o_read      (band_read),
      .o_read_lag  (band_read_lag),
      .i_rd_data   (acc_rdata),
      .o_band_valid(o_band_valid),
      .o_band_entry(o_band_entry),
      .o_band_sum  (o_band_sum),
      .o_band_cells(o_band_cells)
  );

  // Accumulator RAM: reads on odd positions, writes on even ones, side and
  // band reads after the row
  always_comb begin
    acc_en   = 1'b0;
    acc_we   = 1'b0;
    acc_addr = c_lag_r;
    if (f_valid_r) begin
      acc_en   = 1'b1;
      acc_we   = 1'b1;
      acc_addr = f_lag_r;
    end else if (c_valid_r && !c_first_r) begin
      acc_en   = 1'b1;
      acc_addr = c_lag_r;
    end else if (row_state_r == ROW_MINUS) begin
      acc_en   = 1'b1;
      acc_addr = best_lag - side_distance;
    end else if (row_state_r == ROW_PLUS) begin
      acc_en   = 1'b1;
      acc_addr = best_lag + side_distance;
    end else if (band_read) begin
      acc_en   = 1'b1;
      acc_addr = band_read_lag;
    end
  end

  grd_ram_1rw #(
      .WIDTH(ACQ_ACC_W),
      .DEPTH(LAGS)
  ) u_acc (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && acc_en),
      .i_we   (acc_we),
      .i_addr (acc_addr),
      .i_wdata(f_acc_r),
      .o_rdata(acc_rdata)
  );

  assign o_row_done    = row_done_r;
  assign o_side_tested = side_tested_r;
  assign o_side_minus  = side_minus_r;
  assign o_side_plus   = side_plus_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_req, win_desc, lag_full[LOG2-1], i_peaks};

  // Checks
  // verilog_format: off
  a_read_write_apart: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(f_valid_r && c_valid_r && !c_first_r))
    else $error("%m: accumulator read and write in one cycle");
  a_side_after_row: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_state_r inside {ROW_MINUS, ROW_PLUS, ROW_TAKE, ROW_BAND} |-> !c_valid_r && !f_valid_r)
    else $error("%m: side lag or band read while a row is accumulated");
  a_power_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r |-> 33'(b_re2_r) + 33'(b_im2_r) < 33'(2) ** ACQ_POW_W)
    else $error("%m: inverse transform output beyond the block exponent's bound");
  // verilog_format: on

endmodule
