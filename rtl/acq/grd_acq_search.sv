// Transform sequencer and FFT input of the acquisition engine
//
// The sequencer walks the search as lag windows, then Doppler hypotheses,
// then periods, and issues one transform per FFT_POINTS cycles: the code
// transforms of the cache fill while the capture runs, and for each group the
// data transforms of its segments (with a code transform before each segment
// past the cache), then the inverse transform once the coherent sum is
// complete. Every transform starts on an even cycle, which the coherent sum
// RAM relies on. The input side builds each point from the rotated capture,
// the code samples or the coherent sum shifted by its block exponent, three
// cycles after its issue.
module grd_acq_search
  import grd_pkg::*;
  import grd_acq_pkg::*;
#(
    parameter  int FFT_POINTS = LARGE_FFT_POINTS,
    localparam int LOG2       = $clog2(FFT_POINTS),
    localparam int CAP        = cap_samples(FFT_POINTS),
    localparam int CAP_ADDR_W = $clog2(CAP / 4)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input  acq_req_t i_req,
    input  logic     i_fill,
    input  logic     i_search,
    input  logic     i_abort,
    output logic     o_fill_done,
    output logic     o_search_done,

    // Completion of transforms on the output side
    input logic i_data_done,
    input logic i_code_done,
    input logic i_row_done,

    // Block exponent of the finished coherent sum
    input logic [ACQ_EXP_W-1:0] i_exponent,

    // FFT input
    output logic                          o_fft_start,
    output logic        [ACQ_SCALE_W-1:0] o_fft_mask,
    output logic signed [    ACQ_D_W-1:0] o_fft_re,
    output logic signed [    ACQ_D_W-1:0] o_fft_im,

    // Transform descriptors for the output side, taken at each output start
    output logic      o_desc_valid,
    output acq_pass_t o_desc,
    input  logic      i_desc_pop,

    // Capture reads
    output logic                  o_cap_rd_en,
    output logic [CAP_ADDR_W-1:0] o_cap_rd_addr,
    input  logic [          31:0] i_cap_rd_word,

    // Code samples
    output logic                      o_seg_start,
    output logic        [ACQ_S_W-1:0] o_seg_first,
    output logic        [   LOG2-1:0] o_seg_count,
    input  logic signed [ACQ_D_W-1:0] i_code_value,

    // Coherent sum reads for the inverse transform: a pair of entries
    output logic                        o_sum_rd_en,
    output logic        [     LOG2-2:0] o_sum_rd_addr,
    input  logic signed [2*ACQ_Y_W-1:0] i_sum_rd_lo,
    input  logic signed [2*ACQ_Y_W-1:0] i_sum_rd_hi
);

  localparam int SEG = FFT_POINTS / 2;
  localparam int ROT_PHASE_W = LOG2 + 3;
  localparam int DESC_DEPTH = 4;
  localparam int ROUND_W = ACQ_Y_W + 2;
  localparam logic [ACQ_SCALE_W-1:0] INV_MASK = '1;

  typedef enum logic [2:0] {
    SQ_IDLE,
    SQ_FILL,
    SQ_FILL_WAIT,
    SQ_READY,
    SQ_RUN,
    SQ_DRAIN
  } seq_state_e;

  seq_state_e                     state_r;
  logic                           even_r;
  logic        [          LOG2:0] timer_r;
  logic                           issue;
  acq_pass_e                      issue_kind;
  acq_pass_t                      issue_desc;

  // Loop state
  logic        [   ACQ_SEG_W-1:0] seg_r;
  logic                           code_done_r;
  logic                           inv_next_r;
  logic        [   ACQ_WIN_W-1:0] win_r;
  logic        [             7:0] bin_r;
  logic        [             2:0] fine_r;
  logic        [ACQ_NONCOH_W-1:0] period_r;
  logic        [    ACQ_CS_W-1:0] win_base_r;
  logic        [    ACQ_CS_W-1:0] period_base_r;
  logic        [    ACQ_CS_W-1:0] seg_base_r;
  logic signed [      ACQ_CS_W:0] remain_r;
  logic        [     ACQ_S_W-1:0] first_r;
  logic        [     ACQ_S_W+4:0] next_first_r;
  logic                           first_ready_r;
  logic        [             3:0] data_pending_r;
  logic        [             2:0] code_pending_r;
  logic                           issued_all_r;
  logic        [   ACQ_SEG_W-1:0] fill_segments;
  logic signed [             8:0] bin_k;
  logic                           last_group;

  // Input side
  logic                           in_active_r;
  acq_pass_e                      in_kind_r;
  logic        [        LOG2-1:0] in_count_r;
  logic        [   ACQ_CAP_W-1:0] in_cap_r;
  logic        [ ROT_PHASE_W-1:0] in_phase_r;
  logic        [             2:0] in_fine_r;
  logic        [ ACQ_SCALE_W-1:0] in_mask_r;
  logic        [   ACQ_EXP_W-1:0] in_exp_r;
  logic                           s1_start_r;
  logic                           s2_start_r;
  acq_pass_e                      s1_kind_r;
  acq_pass_e                      s2_kind_r;
  logic        [ ACQ_SCALE_W-1:0] s1_mask_r;
  logic        [ ACQ_SCALE_W-1:0] s2_mask_r;
  logic        [   ACQ_EXP_W-1:0] s1_exp_r;
  logic        [   ACQ_EXP_W-1:0] s2_exp_r;
  logic                           s1_point_r;
  logic                           s2_point_r;
  logic                           fft_point_r;
  logic        [             1:0] s1_lane_r;
  logic        [             5:0] s1_rot_r;
  logic                           s1_half_r;
  logic signed [     ACQ_D_W-1:0] s2_rot_re_r;
  logic signed [     ACQ_D_W-1:0] s2_rot_im_r;
  logic signed [     ROUND_W-1:0] s2_sum_re_r;
  logic signed [     ROUND_W-1:0] s2_sum_im_r;
  logic                           fft_start_r;
  logic        [ ACQ_SCALE_W-1:0] fft_mask_r;
  logic signed [     ACQ_D_W-1:0] fft_re_r;
  logic signed [     ACQ_D_W-1:0] fft_im_r;

  // Rounding half of a shift by the block exponent
  function automatic logic signed [ROUND_W-1:0] half(logic [ACQ_EXP_W-1:0] exponent);
    return exponent == '0 ? '0 : ROUND_W'(1) << (exponent - 1'b1);
  endfunction

  function automatic logic [LOG2-1:0] bitrev(logic [LOG2-1:0] t);
    for (int b = 0; b < LOG2; b++) begin
      bitrev[b] = t[LOG2-1-b];
    end
  endfunction

  assign fill_segments = i_req.segments < ACQ_SEG_W'(ACQ_CACHE_SLOTS) ? i_req.segments
      : ACQ_SEG_W'(ACQ_CACHE_SLOTS);
  assign bin_k = 9'(i_req.dop_min) + 9'(bin_r);
  assign last_group = win_r == i_req.windows - 1'b1 && bin_r == i_req.dop_bins - 1'b1
      && fine_r == 3'((1 << i_req.fine_log2) - 1) && period_r == i_req.noncoh - 1'b1;

  // Cycle parity and the transform timer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      even_r  <= 1'b0;
      timer_r <= '0;
    end else begin
      even_r <= !even_r;
      if (issue) begin
        timer_r <= (LOG2 + 1)'(FFT_POINTS - 1);
      end else if (timer_r != '0) begin
        timer_r <= timer_r - 1'b1;
      end
    end
  end

  // Next transform
  always_comb begin
    issue      = 1'b0;
    issue_kind = PASS_DATA;
    if (timer_r == '0 && even_r && !i_abort) begin
      case (state_r)
        SQ_FILL: begin
          issue      = first_ready_r;
          issue_kind = PASS_CODE;
        end
        SQ_RUN: begin
          if (inv_next_r) begin
            issue      = data_pending_r == '0;
            issue_kind = PASS_INV;
          end else if (seg_r >= ACQ_SEG_W'(ACQ_CACHE_SLOTS) && !code_done_r) begin
            issue      = first_ready_r;
            issue_kind = PASS_CODE;
          end else begin
            issue      = 1'b1;
            issue_kind = PASS_DATA;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    issue_desc = '0;
    issue_desc.kind = issue_kind;
    issue_desc.slot = seg_r >= ACQ_SEG_W'(ACQ_CACHE_SLOTS) ? 3'(ACQ_CACHE_SLOTS) : 3'(seg_r);
    issue_desc.first = seg_r == '0;
    issue_desc.last = seg_r == i_req.segments - 1'b1;
    issue_desc.exponent = i_exponent;
    issue_desc.negate = bin_k[0] && seg_r[0];
    issue_desc.bin_shift = 13'(bin_k);
    issue_desc.period_first = period_r == '0;
    issue_desc.period_last = period_r == i_req.noncoh - 1'b1;
    issue_desc.final_row = last_group;
    issue_desc.window = win_r;
    issue_desc.dop          = ACQ_DOP_W'({bin_k, 8'd0})
        + ACQ_DOP_W'(16'(fine_r) << (4'd8 - 4'(i_req.fine_log2)));
  end

  // Sequencer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SQ_IDLE;
    end else if (i_abort) begin
      state_r <= SQ_IDLE;
    end else begin
      case (state_r)
        SQ_IDLE: begin
          if (i_fill) begin
            state_r <= SQ_FILL;
          end else if (i_search) begin
            state_r <= SQ_RUN;
          end
        end
        SQ_FILL: begin
          if (issue && seg_r == fill_segments - 1'b1) begin
            state_r <= SQ_FILL_WAIT;
          end
        end
        SQ_FILL_WAIT: begin
          if (code_pending_r == '0 && timer_r == '0) begin
            state_r <= SQ_READY;
          end
        end
        SQ_READY: begin
          if (i_search) begin
            state_r <= SQ_RUN;
          end
        end
        SQ_RUN: begin
          if (issue && issue_kind == PASS_INV && last_group) begin
            state_r <= SQ_DRAIN;
          end
        end
        default: begin
          if (i_row_done && issued_all_r) begin
            state_r <= SQ_IDLE;
          end
        end
      endcase
    end
  end

  assign o_fill_done   = state_r == SQ_FILL_WAIT && code_pending_r == '0 && timer_r == '0;
  assign o_search_done = state_r == SQ_DRAIN && i_row_done;

  // Loop counters and capture bases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      issued_all_r <= 1'b0;
    end else if (i_fill || i_search) begin
      issued_all_r <= 1'b0;
    end else if (issue && issue_kind == PASS_INV && last_group) begin
      issued_all_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == SQ_IDLE && i_fill) || ((state_r == SQ_IDLE || state_r == SQ_READY) && i_search))
    begin
      seg_r         <= '0;
      code_done_r   <= 1'b0;
      inv_next_r    <= 1'b0;
      win_r         <= '0;
      bin_r         <= '0;
      fine_r        <= '0;
      period_r      <= '0;
      win_base_r    <= '0;
      period_base_r <= '0;
      seg_base_r    <= '0;
      remain_r      <= (ACQ_CS_W + 1)'(i_req.cs_len);
    end else if (issue) begin
      case (issue_kind)
        PASS_CODE: begin
          code_done_r <= 1'b1;
          if (state_r == SQ_FILL) begin
            seg_r    <= seg_r + 1'b1;
            remain_r <= remain_r - (ACQ_CS_W + 1)'(SEG);
          end
        end
        PASS_DATA: begin
          seg_r       <= seg_r + 1'b1;
          code_done_r <= 1'b0;
          seg_base_r  <= seg_base_r + ACQ_CS_W'(SEG);
          remain_r    <= remain_r - (ACQ_CS_W + 1)'(SEG);
          inv_next_r  <= seg_r == i_req.segments - 1'b1;
        end
        default: begin
          seg_r      <= '0;
          inv_next_r <= 1'b0;
          remain_r   <= (ACQ_CS_W + 1)'(i_req.cs_len);
          if (period_r != i_req.noncoh - 1'b1) begin
            period_r      <= period_r + 1'b1;
            period_base_r <= period_base_r + i_req.cs_len;
            seg_base_r    <= period_base_r + i_req.cs_len;
          end else begin
            period_r <= '0;
            if (fine_r != 3'((1 << i_req.fine_log2) - 1)) begin
              fine_r        <= fine_r + 1'b1;
              period_base_r <= win_base_r;
              seg_base_r    <= win_base_r;
            end else begin
              fine_r <= '0;
              if (bin_r != i_req.dop_bins - 1'b1) begin
                bin_r         <= bin_r + 1'b1;
                period_base_r <= win_base_r;
                seg_base_r    <= win_base_r;
              end else begin
                bin_r         <= '0;
                win_r         <= win_r + 1'b1;
                win_base_r    <= win_base_r + ACQ_CS_W'(SEG);
                period_base_r <= win_base_r + ACQ_CS_W'(SEG);
                seg_base_r    <= win_base_r + ACQ_CS_W'(SEG);
              end
            end
          end
        end
      endcase
    end
  end

  // First code sample of the next segment: (m L) mod S, one subtraction a
  // cycle while the current transform streams
  always_ff @(posedge i_clk) begin
    if ((state_r == SQ_IDLE && i_fill) || ((state_r == SQ_IDLE || state_r == SQ_READY) && i_search)
        || (issue && issue_kind == PASS_INV)) begin
      first_r       <= '0;
      first_ready_r <= 1'b1;
    end else if (issue && issue_kind != PASS_INV
                 && (issue_kind == PASS_DATA || state_r == SQ_FILL)) begin
      next_first_r  <= (ACQ_S_W + 5)'(first_r) + (ACQ_S_W + 5)'(SEG);
      first_ready_r <= 1'b0;
    end else if (!first_ready_r) begin
      if (next_first_r >= (ACQ_S_W + 5)'(i_req.s_len)) begin
        next_first_r <= next_first_r - (ACQ_S_W + 5)'(i_req.s_len);
      end else begin
        first_r       <= ACQ_S_W'(next_first_r);
        first_ready_r <= 1'b1;
      end
    end
  end

  // Transforms whose results are still being written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      data_pending_r <= '0;
      code_pending_r <= '0;
    end else begin
      data_pending_r <= data_pending_r + 4'(issue && issue_kind == PASS_DATA) - 4'(i_data_done);
      code_pending_r <= code_pending_r + 3'(issue && issue_kind == PASS_CODE) - 3'(i_code_done);
    end
  end

  // Descriptors wait for their transform at the FFT output
  logic desc_ready;
  logic [2:0] desc_count;

  grd_fifo #(
      .WIDTH($bits(acq_pass_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_abort),
      .i_valid(issue),
      .o_ready(desc_ready),
      .i_data (issue_desc),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_pop),
      .o_data (o_desc),
      .o_count(desc_count)
  );

  // Input side, stage 0: addresses and counters
  assign o_seg_start = issue && issue_kind == PASS_CODE;
  assign o_seg_first = first_r;
  assign o_seg_count = remain_r >= (ACQ_CS_W + 1)'(SEG) ? LOG2'(SEG) : LOG2'(remain_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      in_active_r <= 1'b0;
    end else if (issue) begin
      in_active_r <= 1'b1;
    end else if (in_count_r == LOG2'(FFT_POINTS - 1)) begin
      in_active_r <= 1'b0;
    end
  end

  logic [  ACQ_CAP_W-1:0] cap_index;
  logic [ROT_PHASE_W-1:0] phase;
  logic [       LOG2-1:0] count;
  logic [ROT_PHASE_W-1:0] start_phase;
  logic [       LOG2-1:0] sum_pos;

  assign cap_index   = issue ? ACQ_CAP_W'(seg_base_r) : in_cap_r;
  assign start_phase = ROT_PHASE_W'(seg_base_r) * ROT_PHASE_W'(fine_r);
  assign phase       = issue ? start_phase : in_phase_r;
  assign count       = issue ? '0 : in_count_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      in_kind_r <= issue_kind;
      in_fine_r <= fine_r;
      in_mask_r <= issue_kind == PASS_DATA ? i_req.scale_data
          : issue_kind == PASS_CODE ? i_req.scale_code : INV_MASK;
      in_exp_r <= i_exponent;
    end
    in_count_r <= count + 1'b1;
    in_cap_r   <= cap_index + 1'b1;
    in_phase_r <= phase + ROT_PHASE_W'(issue ? fine_r : in_fine_r);
  end

  assign o_cap_rd_en   = (issue && issue_kind == PASS_DATA) || (in_active_r && in_kind_r == PASS_DATA);
  assign o_cap_rd_addr = CAP_ADDR_W'(cap_index >> 2);
  assign o_sum_rd_en = (issue && issue_kind == PASS_INV) || (in_active_r && in_kind_r == PASS_INV);
  assign sum_pos = bitrev(count);
  assign o_sum_rd_addr = sum_pos[LOG2-1:1];

  // Stage 1: lane, rotation index and pair half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_start_r <= 1'b0;
      s1_point_r <= 1'b0;
    end else begin
      s1_start_r <= issue;
      s1_point_r <= issue || in_active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_kind_r <= issue ? issue_kind : in_kind_r;
    s1_mask_r <= issue ? (issue_kind == PASS_DATA ? i_req.scale_data
        : issue_kind == PASS_CODE ? i_req.scale_code : INV_MASK) : in_mask_r;
    s1_exp_r <= issue ? i_exponent : in_exp_r;
    s1_lane_r <= cap_index[1:0];
    s1_rot_r <= 6'(phase >> (LOG2 + int'(i_req.fine_log2) - 6));
    s1_half_r <= sum_pos[0];
  end

  // Stage 2: rotated capture sample, or the conjugate of the coherent sum
  // with the rounding half of its shift added
  logic        [          7:0] cap_smp;
  logic signed [          4:0] level_i;
  logic signed [          4:0] level_q;
  logic signed [          7:0] rot_cos;
  logic signed [          7:0] rot_sin;
  logic signed [2*ACQ_Y_W-1:0] sum_pair;
  logic signed [  ACQ_Y_W-1:0] sum_re;
  logic signed [  ACQ_Y_W-1:0] sum_im;

  assign cap_smp = i_cap_rd_word[s1_lane_r*8+:8];
  assign level_i = 5'({1'b0, cap_smp[7:4], 1'b0}) - 5'sd15;
  assign level_q = 5'({1'b0, cap_smp[3:0], 1'b0}) - 5'sd15;

  grd_acq_rotation_rom u_rotation (
      .i_index(s1_rot_r),
      .o_cos  (rot_cos),
      .o_sin  (rot_sin)
  );

  assign sum_pair = s1_half_r ? i_sum_rd_hi : i_sum_rd_lo;
  assign sum_re   = sum_pair[2*ACQ_Y_W-1:ACQ_Y_W];
  assign sum_im   = sum_pair[ACQ_Y_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_start_r <= 1'b0;
      s2_point_r <= 1'b0;
    end else begin
      s2_start_r <= s1_start_r;
      s2_point_r <= s1_point_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_kind_r   <= s1_kind_r;
    s2_mask_r   <= s1_mask_r;
    s2_rot_re_r <= ACQ_D_W'(level_i) * ACQ_D_W'(rot_cos) + ACQ_D_W'(level_q) * ACQ_D_W'(rot_sin);
    s2_rot_im_r <= ACQ_D_W'(level_q) * ACQ_D_W'(rot_cos) - ACQ_D_W'(level_i) * ACQ_D_W'(rot_sin);
    s2_exp_r    <= s1_exp_r;
    s2_sum_re_r <= ROUND_W'(sum_re) + half(s1_exp_r);
    s2_sum_im_r <= ~ROUND_W'(sum_im) + half(s1_exp_r) + 1'b1;
  end

  // Stage 3: the FFT input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fft_start_r <= 1'b0;
      fft_point_r <= 1'b0;
    end else begin
      fft_start_r <= s2_start_r;
      fft_point_r <= s2_point_r && s2_kind_r == PASS_INV;
    end
  end

  always_ff @(posedge i_clk) begin
    fft_mask_r <= s2_mask_r;
    case (s2_kind_r)
      PASS_DATA: begin
        fft_re_r <= s2_rot_re_r;
        fft_im_r <= s2_rot_im_r;
      end
      PASS_CODE: begin
        fft_re_r <= i_code_value;
        fft_im_r <= '0;
      end
      default: begin
        fft_re_r <= ACQ_D_W'(s2_sum_re_r >>> s2_exp_r);
        fft_im_r <= ACQ_D_W'(s2_sum_im_r >>> s2_exp_r);
      end
    endcase
  end

  assign o_fft_start = fft_start_r;
  assign o_fft_mask  = fft_mask_r;
  assign o_fft_re    = fft_re_r;
  assign o_fft_im    = fft_im_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_req, desc_count};

  // Checks
  // verilog_format: off
  a_desc_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> desc_ready)
    else $error("%m: transform issued with no room for its descriptor");
  a_issue_even: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> even_r)
    else $error("%m: transform issued on an odd cycle");
  a_inverse_after_sum: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && issue_kind == PASS_INV |-> data_pending_r == '0)
    else $error("%m: inverse transform issued before the coherent sum was complete");
  a_inverse_input: assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      fft_point_r |-> $signed(fft_re_r) >= -(2 ** ACQ_INV_IN_BITS)
      && $signed(fft_re_r) <= 2 ** ACQ_INV_IN_BITS
      && $signed(fft_im_r) >= -(2 ** ACQ_INV_IN_BITS) && $signed(fft_im_r) <= 2 ** ACQ_INV_IN_BITS)
    else $error("%m: inverse transform input outside the block exponent's range");
  a_segment_capture: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && issue_kind == PASS_DATA |-> 32'(seg_base_r) + FFT_POINTS <= CAP)
    else $error("%m: data transform past the end of the capture");
  // verilog_format: on

endmodule
