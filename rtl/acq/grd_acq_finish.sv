// End of a search: noise floor, detection, side-peak test, hand-off, record
//
// This runs once per search, so it is a short sequence over one restoring
// divider and one shift-and-add multiplier, each taking a bit per cycle. The
// bands of the peak list entries are taken out of the noise sum and its cell
// count before the divide. The
// hand-off START is formed from the best peak and the port's write index of
// the moment, offered to the command checks, and its verdict goes into the
// record. A request that ended early gets a record with its status only.
module grd_acq_finish
  import grd_pkg::*;
  import grd_acq_pkg::*;
#(
    parameter  int NUM_PORTS  = LARGE_PORTS,
    parameter  int FFT_POINTS = LARGE_FFT_POINTS,
    localparam int LOG2       = $clog2(FFT_POINTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Start with the request's outcome
    input logic        i_start,
    input acq_status_e i_status,
    input acq_req_t    i_req,
    input logic        i_cache_hit,

    // Search results
    input acq_peak_t [          3:0] i_peaks,
    input logic      [ACQ_SUM_W-1:0] i_noise_sum,
    input logic                      i_side_tested,
    input logic      [ACQ_ACC_W-1:0] i_side_minus,
    input logic      [ACQ_ACC_W-1:0] i_side_plus,

    // Port write indexes, registered in the acquisition engine
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,

    // Hand-off START
    output logic     o_handoff_valid,
    input  logic     i_handoff_ready,
    output cmd_t     o_handoff_cmd,
    input  cmd_rsp_t i_handoff_rsp,

    // Record
    output logic                                 o_rec_valid,
    input  logic                                 i_rec_ready,
    output logic [ACQ_BEATS-1:0][AXI_DATA_W-1:0] o_rec,
    output logic                                 o_done,
    output logic                                 o_busy,
    output logic                                 o_waiting
);

  localparam int MUL_A_W = 48;
  localparam int MUL_B_W = 32;
  localparam int PROD_W = MUL_A_W + MUL_B_W;
  localparam int MUL_LOW_W = 25;
  localparam int DIV_D_W = ACQ_CELLS_W + 1;
  localparam int NF_W = ACQ_ACC_W;
  localparam int SUM_LO_W = ACQ_SUM_W / 2;
  localparam int SUM_HI_W = ACQ_SUM_W - SUM_LO_W;
  localparam int POWER_SHIFT_W = 4;
  localparam int CARR_SHIFT = 37 - LOG2;
  localparam int PORT_IDX_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;

  typedef enum logic [5:0] {
    FIN_IDLE,
    FIN_CELLS,
    FIN_EXCLUDE_LO,
    FIN_EXCLUDE_HI,
    FIN_DIVIDE,
    FIN_DETECT,
    FIN_DETECT_WAIT,
    FIN_DETECT_USE,
    FIN_SIDE,
    FIN_SIDE_WAIT,
    FIN_SIDE_USE,
    FIN_TARGET,
    FIN_TARGET_HI,
    FIN_EPOCH,
    FIN_EPOCH_HI,
    FIN_SPAN,
    FIN_SPAN_HI,
    FIN_AID,
    FIN_AID_WAIT,
    FIN_AID_SHIFT,
    FIN_AID_ROUND,
    FIN_AID_SIGN,
    FIN_RATE,
    FIN_RATE_HI,
    FIN_PHASE,
    FIN_PHASE_WAIT,
    FIN_PHASE_USE,
    FIN_MODULO,
    FIN_SC_RATE,
    FIN_SC_RATE_WAIT,
    FIN_SC_RATE_USE,
    FIN_SC_FRAC,
    FIN_SC_FRAC_WAIT,
    FIN_SC_FRAC_USE,
    FIN_COMMAND,
    FIN_VERDICT,
    FIN_RECORD
  } fin_state_e;

  fin_state_e                         state_r;
  acq_status_e                        status_r;
  logic                               cache_hit_r;
  logic        [                 6:0] step_r;

  // Divider
  logic        [     ACQ_CELLS_W-1:0] cells_r;
  logic        [         DIV_D_W-1:0] rem_r;
  logic        [       ACQ_SUM_W-1:0] quot_r;
  logic        [       ACQ_SUM_W-1:0] dividend_r;
  logic        [           DIV_D_W:0] rem_shift;
  logic        [            NF_W-1:0] floor_r;
  logic        [                 1:0] entry_r;
  logic                               borrow_r;
  logic        [      ACQ_BAND_W-1:0] band_sum;
  logic        [ACQ_BAND_CELLS_W-1:0] band_cells;
  logic        [   POWER_SHIFT_W-1:0] shift_r;
  logic        [                 1:0] exclude_entry;
  logic        [      ACQ_BAND_W-1:0] exclude_band_sum;
  logic        [        SUM_HI_W-1:0] exclude_minuend_r;
  logic        [        SUM_HI_W-1:0] exclude_band_r;
  logic        [          SUM_HI_W:0] exclude_diff;
  logic        [   POWER_SHIFT_W-1:0] shift_best;

  // Multiplier
  logic                               mul_start;
  logic        [         MUL_A_W-1:0] mul_a;
  logic        [         MUL_B_W-1:0] mul_b;
  logic        [         MUL_A_W-1:0] mul_a_r;
  logic        [           MUL_A_W:0] mul_hi_r;
  logic        [         MUL_B_W-1:0] mul_lo_r;
  logic        [                 5:0] mul_count_r;
  logic                               mul_busy_r;
  logic        [           MUL_A_W:0] mul_sum;
  logic        [          PROD_W-1:0] mul_result;
  logic                               mul_done;
  logic                               mul_phase_r;
  logic        [         MUL_LOW_W:0] mul_low_r;
  logic        [ MUL_A_W-MUL_LOW_W:0] mul_high;

  // Results
  logic                               detect_r;
  logic                               side_ok_r;
  logic                               handoff_r;
  logic        [                 2:0] verdict_r;
  logic        [       SMP_IDX_W-1:0] target_r;
  logic        [       SMP_IDX_W-1:0] epoch_r;
  logic        [       SMP_IDX_W-1:0] span_r;
  logic                               carry_r;
  logic signed [         PHASE_W-1:0] carr_rate_r;
  logic        [         PHASE_W-1:0] aid_r;
  logic                               aid_round_r;
  logic        [         PHASE_W-1:0] code_rate_r;
  logic        [         PHASE_W-1:0] phase_frac_r;
  logic        [                31:0] chips_r;
  logic        [        CODE_LEN_W:0] chip_rem_r;
  logic        [                63:0] code_phase_r;
  logic        [         PHASE_W-1:0] sc_rate_r;
  logic        [                63:0] sc_phase_r;
  logic        [       SMP_IDX_W-1:0] index;
  logic        [       ACQ_ACC_W-1:0] side_max;
  logic                               rec_valid_r;

  assign index = i_wr_index[PORT_IDX_W'(32'(i_req.port)<NUM_PORTS?i_req.port : '0)];
  assign side_max = i_side_minus > i_side_plus ? i_side_minus : i_side_plus;
  assign band_sum = i_peaks[entry_r].valid ? i_peaks[entry_r].band_sum : '0;
  assign band_cells = i_peaks[entry_r].valid ? i_peaks[entry_r].band_cells : '0;

  // Power shift of the record: the best peak fills at most 32 bits
  always_comb begin
    shift_best = '0;
    for (int b = ACQ_REPORT_W; b < ACQ_ACC_W; b++) begin
      if (i_peaks[0].power[b]) begin
        shift_best = POWER_SHIFT_W'(b - ACQ_REPORT_W + 1);
      end
    end
  end

  // Shift-and-add multiplier: one bit of b every two cycles, b from its low
  // end. The 49-bit add is split in halves with a registered carry, because
  // it does not fit one cycle. The product is in the registers in the cycle
  // after the last step.
  assign mul_high = mul_hi_r[MUL_A_W:MUL_LOW_W] + (MUL_A_W - MUL_LOW_W + 1)'(mul_low_r[MUL_LOW_W])
      + (mul_lo_r[0] ? (MUL_A_W - MUL_LOW_W + 1)'(mul_a_r[MUL_A_W-1:MUL_LOW_W]) : '0);
  assign mul_sum = {mul_high, mul_low_r[MUL_LOW_W-1:0]};
  assign mul_result = {mul_hi_r[MUL_A_W-1:0], mul_lo_r};
  assign mul_done = mul_busy_r && mul_count_r == '0 && mul_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_busy_r  <= 1'b0;
      mul_phase_r <= 1'b0;
    end else if (mul_start) begin
      mul_busy_r  <= 1'b1;
      mul_phase_r <= 1'b0;
    end else if (mul_busy_r) begin
      mul_phase_r <= !mul_phase_r;
      if (mul_count_r == '0 && mul_phase_r) begin
        mul_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_start) begin
      mul_a_r     <= mul_a;
      mul_hi_r    <= '0;
      mul_lo_r    <= mul_b;
      mul_count_r <= 6'(MUL_B_W - 1);
    end else if (mul_busy_r && !mul_phase_r) begin
      mul_low_r <= (MUL_LOW_W + 1)'(mul_hi_r[MUL_LOW_W-1:0])
          + (mul_lo_r[0] ? (MUL_LOW_W + 1)'(mul_a_r[MUL_LOW_W-1:0]) : '0);
    end else if (mul_busy_r) begin
      {mul_hi_r, mul_lo_r} <= {1'b0, mul_sum, mul_lo_r[MUL_B_W-1:1]};
      if (mul_count_r != '0) begin
        mul_count_r <= mul_count_r - 1'b1;
      end
    end
  end

  always_comb begin
    mul_start = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    case (state_r)
      FIN_DETECT: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_W'(quot_r);
        mul_b     = MUL_B_W'(i_req.thresh);
      end
      FIN_SIDE: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_W'(i_peaks[0].power);
        mul_b     = MUL_B_W'(i_req.side_thr);
      end
      FIN_AID: begin
        mul_start = 1'b1;
        mul_a     = carr_rate_r < 0 ? MUL_A_W'(-carr_rate_r) : MUL_A_W'(carr_rate_r);
        mul_b     = MUL_B_W'(i_req.aid_code);
      end
      FIN_PHASE: begin
        mul_start = 1'b1;
        mul_a     = code_rate_r;
        mul_b     = span_r[MUL_B_W-1:0];
      end
      FIN_SC_RATE: begin
        mul_start = 1'b1;
        mul_a     = code_rate_r;
        mul_b     = MUL_B_W'(i_req.boc_ratio);
      end
      FIN_SC_FRAC: begin
        mul_start = 1'b1;
        mul_a     = phase_frac_r;
        mul_b     = MUL_B_W'(i_req.boc_ratio);
      end
      default: ;
    endcase
  end

  // Band exclusion, one subtractor for both halves of the noise sum. Its
  // operands are registered in the step ahead, because the half and entry
  // selects in front of the subtract left it short of the cycle.
  assign exclude_entry = state_r == FIN_EXCLUDE_HI ? entry_r + 1'b1 : entry_r;
  assign exclude_band_sum = i_peaks[exclude_entry].valid ? i_peaks[exclude_entry].band_sum : '0;
  assign exclude_diff = {1'b0, exclude_minuend_r} - {1'b0, exclude_band_r}
      - (SUM_HI_W + 1)'(borrow_r);

  // Restoring divider step for the noise floor
  assign rem_shift = {rem_r, dividend_r[ACQ_SUM_W-1]};

  // Sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= FIN_IDLE;
      rec_valid_r <= 1'b0;
    end else begin
      case (state_r)
        FIN_IDLE: begin
          if (i_start) begin
            state_r     <= i_status == ACQ_DONE ? FIN_CELLS : FIN_RECORD;
            rec_valid_r <= i_status != ACQ_DONE;
          end
        end
        FIN_EXCLUDE_HI: begin
          if (entry_r == 2'd3) begin
            state_r <= FIN_DIVIDE;
          end else begin
            state_r <= FIN_EXCLUDE_LO;
          end
        end
        FIN_DIVIDE: begin
          if (step_r == '0) begin
            state_r <= FIN_DETECT;
          end
        end
        FIN_DETECT:     state_r <= FIN_DETECT_WAIT;
        FIN_DETECT_WAIT: begin
          if (mul_done) begin
            state_r <= FIN_DETECT_USE;
          end
        end
        FIN_DETECT_USE: state_r <= FIN_SIDE;
        FIN_SIDE:       state_r <= FIN_SIDE_WAIT;
        FIN_SIDE_WAIT: begin
          if (mul_done) begin
            state_r <= FIN_SIDE_USE;
          end
        end
        FIN_SIDE_USE: begin
          if (i_req.handoff_en && detect_r) begin
            state_r <= FIN_TARGET;
          end else begin
            state_r     <= FIN_RECORD;
            rec_valid_r <= 1'b1;
          end
        end
        FIN_AID_WAIT: begin
          if (mul_done) begin
            state_r <= FIN_AID_SHIFT;
          end
        end
        FIN_RATE_HI: begin
          if (span_r[63:32] != '0) begin
            state_r     <= FIN_RECORD;
            rec_valid_r <= 1'b1;
          end else begin
            state_r <= FIN_PHASE;
          end
        end
        FIN_PHASE_WAIT: begin
          if (mul_done) begin
            state_r <= FIN_PHASE_USE;
          end
        end
        FIN_MODULO: begin
          if (step_r == '0) begin
            state_r <= FIN_SC_RATE;
          end
        end
        FIN_SC_RATE_WAIT: begin
          if (mul_done) begin
            state_r <= FIN_SC_RATE_USE;
          end
        end
        FIN_SC_FRAC_WAIT: begin
          if (mul_done) begin
            state_r <= FIN_SC_FRAC_USE;
          end
        end
        FIN_COMMAND: begin
          if (i_handoff_ready) begin
            state_r <= FIN_VERDICT;
          end
        end
        FIN_VERDICT: begin
          if (i_handoff_rsp.valid) begin
            state_r     <= FIN_RECORD;
            rec_valid_r <= 1'b1;
          end
        end
        FIN_RECORD: begin
          if (i_rec_ready) begin
            state_r     <= FIN_IDLE;
            rec_valid_r <= 1'b0;
          end
        end
        default:        state_r <= fin_state_e'(state_r + 1'b1);
      endcase
    end
  end

  // Datapath of the sequence
  always_ff @(posedge i_clk) begin
    borrow_r <= state_r == FIN_EXCLUDE_LO && exclude_diff[SUM_HI_W];
    case (state_r)
      FIN_IDLE: begin
        if (i_start) begin
          status_r    <= i_status;
          cache_hit_r <= i_cache_hit;
          detect_r    <= 1'b0;
          side_ok_r   <= 1'b0;
          handoff_r   <= 1'b0;
          verdict_r   <= '0;
          target_r    <= '0;
          floor_r     <= '0;
          shift_r     <= '0;
          entry_r     <= '0;
        end
      end
      FIN_CELLS: begin
        cells_r           <= ACQ_CELLS_W'(i_req.nd) * ACQ_CELLS_W'(i_req.s_len);
        rem_r             <= '0;
        dividend_r        <= i_noise_sum;
        quot_r            <= '0;
        step_r            <= 7'(ACQ_SUM_W - 1);
        exclude_minuend_r <= SUM_HI_W'(i_noise_sum[SUM_LO_W-1:0]);
        exclude_band_r    <= SUM_HI_W'(exclude_band_sum[SUM_LO_W-1:0]);
      end
      FIN_EXCLUDE_LO: begin
        dividend_r[SUM_LO_W-1:0] <= exclude_diff[SUM_LO_W-1:0];
        exclude_minuend_r <= dividend_r[ACQ_SUM_W-1:SUM_LO_W];
        exclude_band_r <= SUM_HI_W'(exclude_band_sum >> SUM_LO_W);
        cells_r <= cells_r - ACQ_CELLS_W'(band_cells);
      end
      FIN_EXCLUDE_HI: begin
        dividend_r[ACQ_SUM_W-1:SUM_LO_W] <= exclude_diff[SUM_HI_W-1:0];
        exclude_minuend_r <= SUM_HI_W'(dividend_r[SUM_LO_W-1:0]);
        exclude_band_r <= SUM_HI_W'(exclude_band_sum[SUM_LO_W-1:0]);
        entry_r <= entry_r + 1'b1;
      end
      FIN_DIVIDE: begin
        if (rem_shift >= (DIV_D_W + 1)'(cells_r)) begin
          rem_r  <= DIV_D_W'(rem_shift - (DIV_D_W + 1)'(cells_r));
          quot_r <= {quot_r[ACQ_SUM_W-2:0], 1'b1};
        end else begin
          rem_r  <= DIV_D_W'(rem_shift);
          quot_r <= {quot_r[ACQ_SUM_W-2:0], 1'b0};
        end
        dividend_r <= dividend_r << 1;
        if (step_r != '0) begin
          step_r <= step_r - 1'b1;
        end
      end
      FIN_DETECT: begin
        floor_r <= NF_W'(quot_r);
      end
      FIN_DETECT_USE: begin
        detect_r <= i_peaks[0].valid && (PROD_W'(i_peaks[0].power) << 4) >= mul_result;
        shift_r  <= shift_best;
      end
      FIN_SIDE_USE: begin
        side_ok_r <= i_side_tested && (PROD_W'(side_max) << 8) <= mul_result;
      end
      FIN_TARGET: begin
        {carry_r, target_r[31:0]} <= 33'(index[31:0]) + 33'(i_req.margin) + 33'd3;
      end
      FIN_TARGET_HI: begin
        target_r[63:32] <= index[63:32] + 32'(carry_r);
        target_r[1:0]   <= 2'b00;
      end
      FIN_EPOCH: begin
        {carry_r, epoch_r[31:0]} <= 33'(i_req.start[31:0]) + 33'({i_peaks[0].tau, 3'b011});
      end
      FIN_EPOCH_HI: begin
        epoch_r[63:32] <= i_req.start[63:32] + 32'(carry_r);
        carr_rate_r    <= PHASE_W'(i_peaks[0].dop) <<< CARR_SHIFT;
      end
      FIN_SPAN: begin
        {carry_r, span_r[31:0]} <= {1'b0, target_r[31:0]} - {1'b0, epoch_r[31:0]};
      end
      FIN_SPAN_HI: begin
        span_r[63:32] <= target_r[63:32] - epoch_r[63:32] - 32'(carry_r);
      end
      FIN_AID_SHIFT: begin
        // A negative product shifts as the negated ceiling of its magnitude
        aid_r <= PHASE_W'(mul_result >> (16 + int'(i_req.aid_shift)));
        aid_round_r <= carr_rate_r < 0
            && (mul_result & ((PROD_W'(1) << (16 + int'(i_req.aid_shift))) - 1'b1)) != '0;
      end
      FIN_AID_ROUND: begin
        aid_r <= aid_r + PHASE_W'(aid_round_r);
      end
      FIN_AID_SIGN: begin
        aid_r <= carr_rate_r < 0 ? -aid_r : aid_r;
      end
      FIN_RATE: begin
        {carry_r, code_rate_r[23:0]} <= 25'(i_req.code_rate[23:0]) + 25'(aid_r[23:0]);
      end
      FIN_RATE_HI: begin
        code_rate_r[47:24] <= i_req.code_rate[47:24] + aid_r[47:24] + 24'(carry_r);
      end
      FIN_PHASE_USE: begin
        chips_r      <= mul_result[PROD_W-1:PHASE_W];
        phase_frac_r <= mul_result[PHASE_W-1:0];
        chip_rem_r   <= '0;
        step_r       <= 7'd31;
      end
      FIN_MODULO: begin
        if ({chip_rem_r[CODE_LEN_W-1:0], chips_r[31]} >= (CODE_LEN_W + 1)'(i_req.code_len)) begin
          chip_rem_r <= {chip_rem_r[CODE_LEN_W-1:0], chips_r[31]}
              - (CODE_LEN_W + 1)'(i_req.code_len);
        end else begin
          chip_rem_r <= {chip_rem_r[CODE_LEN_W-1:0], chips_r[31]};
        end
        chips_r <= chips_r << 1;
        if (step_r != '0) begin
          step_r <= step_r - 1'b1;
        end
      end
      FIN_SC_RATE_USE: begin
        sc_rate_r <= mul_result[PHASE_W-1:0];
      end
      FIN_SC_FRAC_USE: begin
        code_phase_r <= {16'(chip_rem_r), phase_frac_r};
        sc_phase_r <= {
          16'(16'(chip_rem_r) * 16'(i_req.boc_ratio)) + mul_result[63:48], mul_result[PHASE_W-1:0]
        };
        handoff_r <= 1'b1;
      end
      FIN_VERDICT: begin
        if (i_handoff_rsp.valid) begin
          verdict_r <= i_handoff_rsp.reject;
        end
      end
      default: ;
    endcase
  end

  // Hand-off START
  always_comb begin
    o_handoff_cmd            = '0;
    o_handoff_cmd.op         = OP_START;
    o_handoff_cmd.ch         = i_req.handoff_ch;
    o_handoff_cmd.target     = target_r;
    o_handoff_cmd.carr_rate  = carr_rate_r;
    o_handoff_cmd.code_rate  = code_rate_r;
    o_handoff_cmd.sc_rate    = sc_rate_r;
    o_handoff_cmd.carr_phase = '0;
    o_handoff_cmd.code_phase = code_phase_r;
    o_handoff_cmd.sc_phase   = sc_phase_r;
  end

  assign o_handoff_valid = state_r == FIN_COMMAND;

  // Record
  function automatic logic [ACQ_REPORT_W-1:0] report(logic [ACQ_ACC_W-1:0] power,
                                                     logic [POWER_SHIFT_W-1:0] shift);
    logic [ACQ_ACC_W-1:0] shifted;
    shifted = power >> shift;
    return shifted >> ACQ_REPORT_W != '0 ? '1 : ACQ_REPORT_W'(shifted);
  endfunction

  function automatic logic [63:0] peak_word(logic valid, logic [ACQ_REPORT_W-1:0] power,
                                            logic [ACQ_DOP_W-1:0] dop, logic [15:0] tau);
    return valid ? {power, dop, tau} : '0;
  endfunction

  always_comb begin
    logic done;
    done             = status_r == ACQ_DONE;
    o_rec            = '0;
    o_rec[0][63:0]   = i_req.start;
    o_rec[0][127:64] = handoff_r ? target_r : '0;
    o_rec[1][7:0]    = i_req.tag;
    o_rec[1][9:8]    = i_req.port;
    o_rec[1][15:10]  = i_req.code_slot;
    o_rec[1][19:16]  = status_r;
    o_rec[1][20]     = i_req.reacq;
    o_rec[1][21]     = done && detect_r;
    o_rec[1][22]     = done && handoff_r;
    o_rec[1][23]     = done && i_side_tested;
    o_rec[1][24]     = done && side_ok_r;
    o_rec[1][25]     = cache_hit_r;
    o_rec[1][34:28]  = i_req.handoff_ch;
    o_rec[1][38:36]  = handoff_r ? verdict_r : '0;
    if (done) begin
      o_rec[1][43:40]  = shift_r;
      o_rec[1][95:64]  = report(floor_r, shift_r);
      o_rec[1][127:96] = i_side_tested ? report(side_max, shift_r) : '0;
      for (int q = 0; q < 4; q++) begin
        o_rec[2+q/2][64*(q%2)+:64] = peak_word(i_peaks[q].valid, report(i_peaks[q].power, shift_r),
                                               i_peaks[q].dop, 16'(i_peaks[q].tau));
      end
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_done      = rec_valid_r && i_rec_ready;
  assign o_busy      = state_r != FIN_IDLE;
  assign o_waiting   = state_r == FIN_COMMAND || state_r == FIN_VERDICT;

  logic unused_inputs;
  assign unused_inputs = ^{i_req, quot_r[ACQ_SUM_W-1]};

  // Checks
  // verilog_format: off
  a_record_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(o_rec))
    else $error("%m: record withdrawn or changed before it was taken");
  a_command_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_handoff_valid && !i_handoff_ready |=> o_handoff_valid && $stable(o_handoff_cmd))
    else $error("%m: hand-off command withdrawn or changed before it was taken");
  a_bands_inside_sum: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == FIN_EXCLUDE_HI |-> {1'b0, dividend_r[ACQ_SUM_W-1:SUM_LO_W]}
      >= (SUM_HI_W + 1)'(band_sum >> SUM_LO_W) + (SUM_HI_W + 1)'(borrow_r)
      && cells_r != '0)
    else $error("%m: noise-floor bands larger than the noise sum or its cells");
  a_exclude_low_operands: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == FIN_EXCLUDE_LO |-> exclude_minuend_r == SUM_HI_W'(dividend_r[SUM_LO_W-1:0])
      && exclude_band_r == SUM_HI_W'(band_sum[SUM_LO_W-1:0]) && !borrow_r)
    else $error("%m: low band exclusion operands out of step with the sequence");
  a_exclude_high_operands: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == FIN_EXCLUDE_HI |-> exclude_minuend_r == dividend_r[ACQ_SUM_W-1:SUM_LO_W]
      && exclude_band_r == SUM_HI_W'(band_sum >> SUM_LO_W))
    else $error("%m: high band exclusion operands out of step with the sequence");
  a_start_idle: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> state_r == FIN_IDLE)
    else $error("%m: finish started while busy");
  // verilog_format: on

endmodule
