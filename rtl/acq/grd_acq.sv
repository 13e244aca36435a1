// FFT acquisition engine
//
// A request copies its code, captures the port decimated by 8 from its start
// index and, while the capture runs, fills the code spectrum cache when the
// tag differs. The search then streams data, code and inverse transforms
// through one FFT pipeline, accumulates power per lag window and keeps the
// best peaks. The end of the search forms the noise floor and the optional
// hand-off START, and writes one record to the acquisition ring. An early end
// (port down, abort) waits for the pipeline to drain before its record.
module grd_acq
  import grd_pkg::*;
  import grd_acq_pkg::*;
#(
    parameter  int NUM_PORTS  = LARGE_PORTS,
    parameter  int FFT_POINTS = LARGE_FFT_POINTS,
    localparam int LOG2       = $clog2(FFT_POINTS),
    localparam int CAP        = cap_samples(FFT_POINTS),
    localparam int CAP_ADDR_W = $clog2(CAP / 4)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register window 0x0A00 to 0x0AFF
    input  reg_req_t i_reg_req,
    output reg_rsp_t o_reg_rsp,

    // Samples written into the sample buffers, and port state
    input logic                                i_smp_valid,
    input logic [   PORT_W-1:0]                i_smp_port,
    input smp_t                                i_smp,
    input logic [SMP_IDX_W-1:0]                i_smp_index,
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input logic [NUM_PORTS-1:0]                i_port_up,
    input logic [NUM_PORTS-1:0]                i_port_down,

    // Code RAM client
    output code_rd_req_t o_code_req,
    input  logic         i_code_gnt,
    input  code_rd_rsp_t i_code_rsp,

    // Reacquisition requests
    input logic       i_reacq_valid,
    input acq_reacq_t i_reacq,

    // Hand-off START to the command checks
    output logic     o_handoff_valid,
    input  logic     i_handoff_ready,
    output cmd_t     o_handoff_cmd,
    input  cmd_rsp_t i_handoff_rsp,

    // Record to the acquisition ring
    output logic                                 o_rec_valid,
    input  logic                                 i_rec_ready,
    output logic [ACQ_BEATS-1:0][AXI_DATA_W-1:0] o_rec,

    // Events
    output logic o_evt_done,
    output logic o_evt_reacq
);

  localparam int DRAIN_CYCLES = 2 * FFT_POINTS + 64;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [2:0] {
    ACQ_IDLE,
    ACQ_PREPARE,
    ACQ_SEARCH,
    ACQ_DRAIN,
    ACQ_FINISH
  } acq_state_e;

  // Sample tap and port state, registered three times: the checks compare
  // the start index with the first register in the cycle before their outcome
  // leaves through a register, and the decimator takes the third
  logic                                tap_a_valid_r;
  logic [   PORT_W-1:0]                tap_a_port_r;
  smp_t                                tap_a_smp_r;
  logic [SMP_IDX_W-1:0]                tap_a_index_r;
  logic                                tap_b_valid_r;
  logic                                tap_c_valid_r;
  logic [   PORT_W-1:0]                tap_b_port_r;
  logic [   PORT_W-1:0]                tap_c_port_r;
  smp_t                                tap_b_smp_r;
  smp_t                                tap_c_smp_r;
  logic [SMP_IDX_W-1:0]                tap_b_index_r;
  logic [SMP_IDX_W-1:0]                tap_c_index_r;
  logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] wr_index_r;
  logic [NUM_PORTS-1:0]                port_up_r;
  logic [NUM_PORTS-1:0]                port_down_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_a_valid_r <= 1'b0;
      tap_b_valid_r <= 1'b0;
      port_up_r     <= '0;
      port_down_r   <= '0;
    end else begin
      tap_a_valid_r <= i_smp_valid;
      tap_b_valid_r <= tap_a_valid_r;
      tap_c_valid_r <= tap_b_valid_r;
      port_up_r     <= i_port_up;
      port_down_r   <= i_port_down;
    end
  end

  always_ff @(posedge i_clk) begin
    tap_a_port_r  <= i_smp_port;
    tap_a_smp_r   <= i_smp;
    tap_a_index_r <= i_smp_index;
    tap_b_port_r  <= tap_a_port_r;
    tap_b_smp_r   <= tap_a_smp_r;
    tap_b_index_r <= tap_a_index_r;
    tap_c_port_r  <= tap_b_port_r;
    tap_c_smp_r   <= tap_b_smp_r;
    tap_c_index_r <= tap_b_index_r;
    wr_index_r    <= i_wr_index;
  end

  // Control
  acq_state_e                         state_r;
  acq_req_t                           req_r;
  acq_status_e                        status_r;
  logic                               copied_r;
  logic                               filled_r;
  logic                               captured_r;
  logic                               search_go;
  logic        [         DRAIN_W-1:0] drain_r;
  logic                               fin_start;
  acq_status_e                        fin_status;
  logic                               fin_cache_hit;
  logic                               cache_valid_r;
  acq_tag_t                           cache_tag_r;
  acq_tag_t                           req_tag;
  logic                               cache_hit_r;
  logic        [                31:0] count_r;
  logic        [                31:0] cycles_r;
  logic                               counting_r;

  // Unit links
  logic                               request;
  acq_req_t                           req_new;
  acq_status_e                        req_status;
  logic                               abort;
  logic                               cancel;
  logic                               flush;
  logic                               accept;
  logic                               cap_done;
  logic                               cap_port_fail;
  logic                               copy_done;
  logic                               fill_done;
  logic                               search_done;
  logic                               data_done;
  logic                               code_done;
  logic                               row_done;
  logic                               fft_in_start;
  logic        [     ACQ_SCALE_W-1:0] fft_in_mask;
  logic signed [         ACQ_D_W-1:0] fft_in_re;
  logic signed [         ACQ_D_W-1:0] fft_in_im;
  logic                               fft_out_start;
  logic signed [         ACQ_D_W-1:0] fft_out_re;
  logic signed [         ACQ_D_W-1:0] fft_out_im;
  logic                               desc_valid;
  acq_pass_t                          desc;
  logic                               cap_rd_en;
  logic        [      CAP_ADDR_W-1:0] cap_rd_addr;
  logic        [                31:0] cap_rd_word;
  logic                               seg_start;
  logic        [         ACQ_S_W-1:0] seg_first;
  logic        [            LOG2-1:0] seg_count;
  logic signed [         ACQ_D_W-1:0] code_value;
  logic                               sum_rd_en;
  logic        [            LOG2-2:0] sum_rd_addr;
  logic signed [       2*ACQ_Y_W-1:0] sum_rd_lo;
  logic signed [       2*ACQ_Y_W-1:0] sum_rd_hi;
  logic                               final_valid;
  acq_cell_t                          final_cell;
  acq_peak_t   [                 3:0] peaks;
  logic        [       ACQ_EXP_W-1:0] exponent;
  logic                               band_valid;
  logic        [                 1:0] band_entry;
  logic        [      ACQ_BAND_W-1:0] band_sum;
  logic        [ACQ_BAND_CELLS_W-1:0] band_cells;
  logic        [       ACQ_SUM_W-1:0] noise_sum;
  logic                               side_tested;
  logic        [       ACQ_ACC_W-1:0] side_minus;
  logic        [       ACQ_ACC_W-1:0] side_plus;
  logic                               fin_busy;
  logic                               fin_waiting;
  logic                               rec_done;
  logic                               busy;

  assign busy = state_r != ACQ_IDLE;

  // An abort or a lost port ends the request: every unit drops its part
  assign cancel = ((state_r == ACQ_PREPARE || state_r == ACQ_SEARCH) && abort)
      || (state_r == ACQ_PREPARE && cap_port_fail);
  assign accept = request && req_status == ACQ_DONE;

  // Cache tag of a request
  always_comb begin
    req_tag.code_slot  = req_new.code_slot;
    req_tag.code_len   = req_new.code_len;
    req_tag.spc_log2   = req_new.spc_log2;
    req_tag.boc_ratio  = req_new.boc_ratio;
    req_tag.boc_cos    = req_new.boc_cos;
    req_tag.coh        = req_new.coh;
    req_tag.scale_code = req_new.scale_code;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ACQ_IDLE;
      copied_r      <= 1'b0;
      filled_r      <= 1'b0;
      captured_r    <= 1'b0;
      cache_valid_r <= 1'b0;
      status_r      <= ACQ_DONE;
    end else begin
      case (state_r)
        ACQ_IDLE: begin
          if (request) begin
            state_r    <= accept ? ACQ_PREPARE : ACQ_FINISH;
            status_r   <= req_status;
            copied_r   <= 1'b0;
            filled_r   <= 1'b0;
            captured_r <= 1'b0;
            if (accept && !(cache_valid_r && cache_tag_r == req_tag)) begin
              cache_valid_r <= 1'b0;
            end
          end else if (flush) begin
            cache_valid_r <= 1'b0;
          end
        end
        ACQ_PREPARE: begin
          if (copy_done) begin
            copied_r <= 1'b1;
            filled_r <= cache_hit_r;
          end
          if (fill_done) begin
            filled_r      <= 1'b1;
            cache_valid_r <= 1'b1;
          end
          if (cap_done) begin
            captured_r <= 1'b1;
          end
          if (abort || cap_port_fail) begin
            state_r  <= ACQ_DRAIN;
            status_r <= abort ? ACQ_ABORT : ACQ_PORT;
          end else if (search_go) begin
            state_r <= ACQ_SEARCH;
          end
        end
        ACQ_SEARCH: begin
          if (abort) begin
            state_r  <= ACQ_DRAIN;
            status_r <= ACQ_ABORT;
          end else if (search_done) begin
            state_r <= ACQ_FINISH;
          end
        end
        ACQ_DRAIN: begin
          if (drain_r == '0) begin
            state_r <= ACQ_FINISH;
          end
        end
        default: begin
          if (rec_done) begin
            state_r <= ACQ_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ACQ_IDLE && request) begin
      req_r       <= req_new;
      cache_hit_r <= accept && cache_valid_r && cache_tag_r == req_tag;
      if (accept) begin
        cache_tag_r <= req_tag;
      end
    end
  end

  assign search_go = captured_r && filled_r && copied_r;

  // Drain the FFT pipeline after an early end
  always_ff @(posedge i_clk) begin
    if (state_r != ACQ_DRAIN) begin
      drain_r <= DRAIN_W'(DRAIN_CYCLES);
    end else if (drain_r != '0) begin
      drain_r <= drain_r - 1'b1;
    end
  end

  // Finish: after the search, or straight away for an early end
  assign fin_start = (state_r == ACQ_SEARCH && search_done && !abort)
      || (state_r == ACQ_DRAIN && drain_r == '0)
      || (state_r == ACQ_IDLE && request && !accept);
  assign fin_status = state_r == ACQ_IDLE ? req_status : status_r;

  // A refusal starts the finish in its request's own cycle, before cache_hit_r
  // takes the request, so its record would carry the last search's hit
  assign fin_cache_hit = state_r != ACQ_IDLE && cache_hit_r;

  // Search time, from the end of the capture to the record, without the wait
  // for the hand-off verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r <= 1'b0;
      count_r    <= '0;
      cycles_r   <= '0;
    end else begin
      if (state_r == ACQ_PREPARE && cap_done) begin
        counting_r <= 1'b1;
        count_r    <= '0;
      end else if (counting_r && !fin_waiting) begin
        count_r <= count_r + 1'b1;
      end
      if (o_rec_valid || state_r == ACQ_IDLE) begin
        counting_r <= 1'b0;
      end
      if (rec_done && status_r == ACQ_DONE && state_r == ACQ_FINISH) begin
        cycles_r <= count_r;
      end
    end
  end

  // Registers and request checks
  grd_acq_regs #(
      .NUM_PORTS (NUM_PORTS),
      .FFT_POINTS(FFT_POINTS)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reg_req    (i_reg_req),
      .o_reg_rsp    (o_reg_rsp),
      .i_wr_index   (wr_index_r),
      .i_port_up    (port_up_r),
      .i_reacq_valid(i_reacq_valid),
      .i_reacq      (i_reacq),
      .o_evt_reacq  (o_evt_reacq),
      .i_busy       (busy),
      .o_request    (request),
      .o_req        (req_new),
      .o_req_status (req_status),
      .o_abort      (abort),
      .o_flush      (flush),
      .i_cache_valid(cache_valid_r),
      .i_rec_done   (rec_done),
      .i_rec_status (status_r),
      .i_cycles     (cycles_r)
  );

  // Decimator and capture
  grd_acq_capture #(
      .NUM_PORTS (NUM_PORTS),
      .FFT_POINTS(FFT_POINTS)
  ) u_capture (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_arm      (accept),
      .i_req      (req_new),
      .i_abort    (cancel),
      .o_done     (cap_done),
      .o_port_fail(cap_port_fail),
      .i_smp_valid(tap_c_valid_r),
      .i_smp_port (tap_c_port_r),
      .i_smp      (tap_c_smp_r),
      .i_smp_index(tap_c_index_r),
      .i_port_up  (port_up_r),
      .i_port_down(port_down_r),
      .i_rd_en    (cap_rd_en),
      .i_rd_addr  (cap_rd_addr),
      .o_rd_word  (cap_rd_word)
  );

  // Code copy and code samples
  grd_acq_code #(
      .FFT_POINTS(FFT_POINTS)
  ) u_code (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_copy     (accept),
      .i_req      (req_new),
      .i_abort    (cancel),
      .o_copy_done(copy_done),
      .o_code_req (o_code_req),
      .i_code_gnt (i_code_gnt),
      .i_code_rsp (i_code_rsp),
      .i_seg_start(seg_start),
      .i_seg_first(seg_first),
      .i_seg_count(seg_count),
      .o_value    (code_value)
  );

  // Sequencer and FFT input
  logic fill_go;
  logic search_start;

  assign fill_go      = state_r == ACQ_PREPARE && copy_done && !cache_hit_r && !abort;
  assign search_start = state_r == ACQ_PREPARE && search_go && !abort && !cap_port_fail;

  grd_acq_search #(
      .FFT_POINTS(FFT_POINTS)
  ) u_search (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (req_r),
      .i_fill       (fill_go),
      .i_search     (search_start),
      .i_abort      (cancel),
      .o_fill_done  (fill_done),
      .o_search_done(search_done),
      .i_data_done  (data_done),
      .i_code_done  (code_done),
      .i_row_done   (row_done),
      .i_exponent   (exponent),
      .o_fft_start  (fft_in_start),
      .o_fft_mask   (fft_in_mask),
      .o_fft_re     (fft_in_re),
      .o_fft_im     (fft_in_im),
      .o_desc_valid (desc_valid),
      .o_desc       (desc),
      .i_desc_pop   (fft_out_start),
      .o_cap_rd_en  (cap_rd_en),
      .o_cap_rd_addr(cap_rd_addr),
      .i_cap_rd_word(cap_rd_word),
      .o_seg_start  (seg_start),
      .o_seg_first  (seg_first),
      .o_seg_count  (seg_count),
      .i_code_value (code_value),
      .o_sum_rd_en  (sum_rd_en),
      .o_sum_rd_addr(sum_rd_addr),
      .i_sum_rd_lo  (sum_rd_lo),
      .i_sum_rd_hi  (sum_rd_hi)
  );

  // FFT pipeline
  grd_acq_fft #(
      .POINTS(FFT_POINTS)
  ) u_fft (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(fft_in_start),
      .i_mask (fft_in_mask),
      .i_re   (fft_in_re),
      .i_im   (fft_in_im),
      .o_start(fft_out_start),
      .o_re   (fft_out_re),
      .o_im   (fft_out_im)
  );

  // Code spectra, products and coherent sum
  grd_acq_spectra #(
      .FFT_POINTS(FFT_POINTS)
  ) u_spectra (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_prod_shift (req_r.prod_shift),
      .i_abort      (cancel),
      .i_fft_start  (fft_out_start),
      .i_fft_re     (fft_out_re),
      .i_fft_im     (fft_out_im),
      .i_desc_valid (desc_valid),
      .i_desc       (desc),
      .o_data_done  (data_done),
      .o_code_done  (code_done),
      .o_exponent   (exponent),
      .i_sum_rd_en  (sum_rd_en),
      .i_sum_rd_addr(sum_rd_addr),
      .o_sum_rd_lo  (sum_rd_lo),
      .o_sum_rd_hi  (sum_rd_hi)
  );

  // Power and accumulation
  grd_acq_accum #(
      .FFT_POINTS(FFT_POINTS)
  ) u_accum (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (req_r),
      .i_abort      (cancel),
      .i_fft_start  (fft_out_start),
      .i_fft_re     (fft_out_re),
      .i_fft_im     (fft_out_im),
      .i_desc_valid (desc_valid),
      .i_desc       (desc),
      .o_cell_valid (final_valid),
      .o_cell       (final_cell),
      .i_peaks      (peaks),
      .o_band_valid (band_valid),
      .o_band_entry (band_entry),
      .o_band_sum   (band_sum),
      .o_band_cells (band_cells),
      .o_row_done   (row_done),
      .o_side_tested(side_tested),
      .o_side_minus (side_minus),
      .o_side_plus  (side_plus)
  );

  // Peaks and noise sum
  grd_acq_peak u_peak (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (search_start),
      .i_req       (req_r),
      .i_cell_valid(final_valid),
      .i_cell      (final_cell),
      .i_band_valid(band_valid),
      .i_band_entry(band_entry),
      .i_band_sum  (band_sum),
      .i_band_cells(band_cells),
      .o_peaks     (peaks),
      .o_noise_sum (noise_sum)
  );

  // Noise floor, detection, hand-off and record
  grd_acq_finish #(
      .NUM_PORTS (NUM_PORTS),
      .FFT_POINTS(FFT_POINTS)
  ) u_finish (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (fin_start),
      .i_status       (fin_status),
      .i_req          (req_r),
      .i_cache_hit    (fin_cache_hit),
      .i_peaks        (peaks),
      .i_noise_sum    (noise_sum),
      .i_side_tested  (side_tested),
      .i_side_minus   (side_minus),
      .i_side_plus    (side_plus),
      .i_wr_index     (wr_index_r),
      .o_handoff_valid(o_handoff_valid),
      .i_handoff_ready(i_handoff_ready),
      .o_handoff_cmd  (o_handoff_cmd),
      .i_handoff_rsp  (i_handoff_rsp),
      .o_rec_valid    (o_rec_valid),
      .i_rec_ready    (i_rec_ready),
      .o_rec          (o_rec),
      .o_done         (rec_done),
      .o_busy         (fin_busy),
      .o_waiting      (fin_waiting)
  );

  assign o_evt_done = rec_done;

  // Checks
  // verilog_format: off
  a_request_when_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request |-> state_r == ACQ_IDLE)
    else $error("%m: request while the engine is busy");
  a_finish_once: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fin_start |-> !fin_busy)
    else $error("%m: finish started twice");
  // verilog_format: on

endmodule
