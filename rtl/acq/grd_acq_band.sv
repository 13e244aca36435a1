// Noise-floor bands of the acquisition engine's peak list
//
// At the end of a final row, every list entry whose cell came from that row
// takes the sum and count of the row's powers within one chip of its lag,
// leaving out lags within one chip of a fresh entry ahead of it. Each entry
// gets a fixed slot of 16 steps, so the whole pass takes 64 cycles.
module grd_acq_band
  import grd_pkg::*;
  import grd_acq_pkg::*;
#(
    parameter  int FFT_POINTS = LARGE_FFT_POINTS,
    localparam int LOG2       = $clog2(FFT_POINTS),
    localparam int LAG_W      = LOG2 - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input acq_req_t i_req,
    input logic     i_abort,

    // Pass over the row that just ended
    input  logic                      i_run,
    input  logic      [ACQ_WIN_W-1:0] i_window,
    input  acq_peak_t [          3:0] i_peaks,
    output logic                      o_last,

    // Accumulator reads, data one cycle after the read
    output logic                 o_read,
    output logic [    LAG_W-1:0] o_read_lag,
    input  logic [ACQ_ACC_W-1:0] i_rd_data,

    // Band of an entry
    output logic                        o_band_valid,
    output logic [                 1:0] o_band_entry,
    output logic [      ACQ_BAND_W-1:0] o_band_sum,
    output logic [ACQ_BAND_CELLS_W-1:0] o_band_cells
);

  localparam int LAGS = FFT_POINTS / 2;
  localparam int BAND_LO_W = ACQ_BAND_W / 2;
  localparam int BAND_HI_W = ACQ_BAND_W - BAND_LO_W;
  localparam int OFFSET_W = LAG_W + 2;
  localparam int STEP_W = 4;
  localparam int EMIT_STEP = 2 ** STEP_W - 1;

  logic        [                 1:0] entry_r;
  logic        [          STEP_W-1:0] step_r;
  logic        [           LAG_W-1:0] spc;
  logic        [                 3:0] fresh;
  logic        [                 3:0] fresh_r;
  logic signed [          OFFSET_W:0] spc_signed;
  logic signed [        OFFSET_W-1:0] lag;
  logic                               pick_r;
  logic signed [        OFFSET_W-1:0] lag_r;
  logic        [                 1:0] pick_entry_r;
  logic                               taken;
  logic                               read_r;
  logic        [       ACQ_ACC_W-1:0] value_r;
  logic                               value_valid_r;
  logic        [       BAND_LO_W-1:0] low_r;
  logic        [       BAND_HI_W-1:0] high_r;
  logic                               carry_r;
  logic        [       BAND_HI_W-1:0] high_add_r;
  logic                               high_pending_r;
  logic        [ACQ_BAND_CELLS_W-1:0] cells_r;
  logic                               emit_r;
  logic        [                 1:0] emit_entry_r;

  // Slot steps: lags are picked in the first 2 SPC + 1 steps of a slot, read one
  // step later, summed in two halves, and the band leaves in the last step
  assign spc = LAG_W'(1) << i_req.spc_log2;

  for (genvar q = 0; q < 4; q++) begin : g_fresh
    assign fresh[q] = i_peaks[q].valid && i_peaks[q].fresh;
  end

  // The entries' fresh marks as the row ended, because each is cleared as its
  // band is written
  always_ff @(posedge i_clk) begin
    if (!i_run) begin
      fresh_r <= fresh;
    end
  end

  assign spc_signed = $signed((OFFSET_W + 1)'(spc));

  assign lag = OFFSET_W'(i_peaks[entry_r].lag[LAG_W-1:0]) - OFFSET_W'(spc) + OFFSET_W'(step_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      entry_r <= '0;
      step_r  <= '0;
    end else if (i_run) begin
      step_r <= step_r + 1'b1;
      if (step_r == STEP_W'(EMIT_STEP)) begin
        entry_r <= entry_r + 1'b1;
      end
    end else begin
      entry_r <= '0;
      step_r  <= '0;
    end
  end

  // Pick: a lag of the band of a fresh entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pick_r <= 1'b0;
    end else begin
      pick_r <= i_run && fresh_r[entry_r] && LAG_W'(step_r) <= (spc << 1);
    end
  end

  always_ff @(posedge i_clk) begin
    lag_r        <= lag;
    pick_entry_r <= entry_r;
  end

  // Take: the lag lies in the window and below one period, and no fresh entry
  // ahead in the list lies within one chip of it
  always_comb begin
    taken = pick_r && lag_r >= 0 && lag_r < $signed(OFFSET_W'(LAGS)) &&
        {i_window, LAG_W'(lag_r)} < (ACQ_WIN_W + LAG_W)'(i_req.s_len);
    for (int j = 0; j < 3; j++) begin
      logic signed [OFFSET_W:0] distance;
      distance = (OFFSET_W + 1)'(lag_r) - (OFFSET_W + 1)'(i_peaks[j].lag[LAG_W-1:0]);
      if (2'(j) < pick_entry_r && fresh_r[j] && distance <= spc_signed
          && distance >= -spc_signed) begin
        taken = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      read_r        <= 1'b0;
      value_valid_r <= 1'b0;
    end else begin
      read_r        <= taken;
      value_valid_r <= read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    value_r <= read_r ? i_rd_data : '0;
  end

  // Sum in two halves, the high one a cycle behind with the carry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || !i_run || emit_r) begin
      low_r          <= '0;
      high_r         <= '0;
      carry_r        <= 1'b0;
      high_add_r     <= '0;
      high_pending_r <= 1'b0;
      cells_r        <= '0;
    end else begin
      high_pending_r <= value_valid_r;
      if (value_valid_r) begin
        {carry_r, low_r} <= (BAND_LO_W + 1)'(low_r) + (BAND_LO_W + 1)'(value_r[BAND_LO_W-1:0]);
        high_add_r <= BAND_HI_W'(value_r >> BAND_LO_W);
        cells_r <= cells_r + 1'b1;
      end
      if (high_pending_r) begin
        high_r <= high_r + high_add_r + BAND_HI_W'(carry_r);
      end
    end
  end

  // Emit in the last step of the slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      emit_r <= 1'b0;
    end else begin
      emit_r <= i_run && step_r == STEP_W'(EMIT_STEP - 1) && fresh_r[entry_r];
    end
  end

  always_ff @(posedge i_clk) begin
    emit_entry_r <= entry_r;
  end

  assign o_band_valid = emit_r;
  assign o_band_entry = emit_entry_r;
  assign o_band_sum   = {high_r, low_r};
  assign o_band_cells = cells_r;

  assign o_last       = i_run && entry_r == 2'd3 && step_r == STEP_W'(EMIT_STEP);
  assign o_read       = taken;
  assign o_read_lag   = LAG_W'(lag_r);

  logic unused_inputs;
  assign unused_inputs = ^{i_req, i_peaks};

  // Checks
  // verilog_format: off
  a_band_one_chip: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_band_valid |-> 32'(o_band_cells) <= 2 * 32'(spc) + 1)
    else $error("%m: band with more cells than one chip either side");
  a_band_steady_list: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run && $past(i_run) |-> $stable(i_peaks[0].lag) && $stable(i_peaks[1].lag)
      && $stable(i_peaks[2].lag) && $stable(i_peaks[3].lag))
    else $error("%m: peak list changed during the band pass");
  // verilog_format: on

endmodule
