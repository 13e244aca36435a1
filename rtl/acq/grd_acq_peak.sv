// Top four peaks and the noise sum of the acquisition engine
//
// Cells arrive at most every other cycle. A cell is compared with the four
// entries in its first cycle and the list is rebuilt in the second: a cell
// within one chip of an entry replaces it when larger, any other cell is
// inserted when it beats the last entry, and an inserted cell goes behind
// every entry of at least its power. A placed cell is marked fresh until the
// end of its row brings its noise-floor band. The sum of all cell powers for
// the noise floor is added in two halves over the same two cycles.
module grd_acq_peak
  import grd_pkg::*;
  import grd_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_clear,
    input acq_req_t i_req,

    input logic      i_cell_valid,
    input acq_cell_t i_cell,

    input logic                        i_band_valid,
    input logic [                 1:0] i_band_entry,
    input logic [      ACQ_BAND_W-1:0] i_band_sum,
    input logic [ACQ_BAND_CELLS_W-1:0] i_band_cells,

    output acq_peak_t [          3:0] o_peaks,
    output logic      [ACQ_SUM_W-1:0] o_noise_sum
);

  localparam int HALF_W = ACQ_SUM_W / 2;

  acq_peak_t [        3:0] list_r;
  acq_peak_t               cell_r;
  logic                    cell_valid_r;
  logic      [        3:0] near;
  logic      [        3:0] larger;
  logic      [        3:0] at_least;
  logic      [        3:0] near_r;
  logic      [        3:0] larger_r;
  logic      [        3:0] at_least_r;

  logic      [ HALF_W-1:0] sum_lo_r;
  logic      [ HALF_W-1:0] sum_hi_r;
  logic                    carry_r;
  logic      [ HALF_W-1:0] high_add_r;
  logic                    high_pending_r;

  // First cycle: distances and powers against each entry
  logic      [ACQ_S_W-1:0] spc;
  assign spc = ACQ_S_W'(1) << i_req.spc_log2;

  for (genvar e = 0; e < 4; e++) begin : g_compare
    logic [ACQ_S_W-1:0] distance;
    assign distance = i_cell.tau >= list_r[e].tau ? i_cell.tau - list_r[e].tau
        : list_r[e].tau - i_cell.tau;
    assign near[e] = list_r[e].valid && (distance <= spc || distance >= i_req.s_len - spc);
    assign larger[e] = i_cell.power > list_r[e].power;
    assign at_least[e] = list_r[e].valid && !larger[e];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      cell_valid_r <= 1'b0;
    end else begin
      cell_valid_r <= i_cell_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cell_r.valid      <= 1'b1;
    cell_r.fresh      <= 1'b1;
    cell_r.tau        <= i_cell.tau;
    cell_r.lag        <= i_cell.lag;
    cell_r.dop        <= i_cell.dop;
    cell_r.power      <= i_cell.power;
    cell_r.band_sum   <= '0;
    cell_r.band_cells <= '0;
    near_r            <= near;
    larger_r          <= larger;
    at_least_r        <= at_least;
  end

  // Second cycle: remove the replaced or the dropped entry, insert the cell
  logic            take;
  logic      [2:0] remove;
  logic      [2:0] place;
  acq_peak_t [3:0] kept;
  acq_peak_t [3:0] rebuilt;

  always_comb begin
    take   = 1'b0;
    remove = 3'd4;
    if (near_r != '0) begin
      for (int e = 3; e >= 0; e--) begin
        if (near_r[e]) begin
          remove = 3'(e);
        end
      end
      take = larger_r[remove[1:0]];
    end else if (!list_r[3].valid) begin
      take = 1'b1;
    end else if (larger_r[3]) begin
      take   = 1'b1;
      remove = 3'd3;
    end

    // Entries that stay, in order
    for (int q = 0; q < 4; q++) begin
      kept[q] = '0;
      if (3'(q) < remove) begin
        kept[q] = list_r[q];
      end else if (q < 3) begin
        kept[q] = list_r[q+1];
      end
    end

    // The cell goes behind every staying entry of at least its power
    place = '0;
    for (int e = 0; e < 4; e++) begin
      if (at_least_r[e] && 3'(e) != remove) begin
        place = place + 1'b1;
      end
    end

    for (int q = 0; q < 4; q++) begin
      if (3'(q) < place) begin
        rebuilt[q] = kept[q];
      end else if (3'(q) == place) begin
        rebuilt[q] = cell_r;
      end else begin
        rebuilt[q] = kept[q-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      list_r <= '0;
    end else if (cell_valid_r && take) begin
      list_r <= rebuilt;
    end else if (i_band_valid) begin
      list_r[i_band_entry].fresh      <= 1'b0;
      list_r[i_band_entry].band_sum   <= i_band_sum;
      list_r[i_band_entry].band_cells <= i_band_cells;
    end
  end

  // Noise sum: low half with the cell, high half with its carry a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sum_lo_r       <= '0;
      sum_hi_r       <= '0;
      carry_r        <= 1'b0;
      high_add_r     <= '0;
      high_pending_r <= 1'b0;
    end else begin
      high_pending_r <= i_cell_valid;
      if (i_cell_valid) begin
        {carry_r, sum_lo_r} <= {1'b0, sum_lo_r} + (HALF_W + 1)'(i_cell.power[HALF_W-1:0]);
        high_add_r          <= HALF_W'(i_cell.power >> HALF_W);
      end
      if (high_pending_r) begin
        sum_hi_r <= sum_hi_r + high_add_r + HALF_W'(carry_r);
      end
    end
  end

  assign o_peaks     = list_r;
  assign o_noise_sum = {sum_hi_r, sum_lo_r};

  logic unused_req;
  assign unused_req = ^i_req;

  // Checks
  // verilog_format: off
  a_cells_apart: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cell_valid |=> !i_cell_valid)
    else $error("%m: cells in adjacent cycles");
  a_band_between_rows: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_band_valid |-> !cell_valid_r && !i_cell_valid && list_r[i_band_entry].fresh)
    else $error("%m: band of an entry that is not fresh, or while cells arrive");
  a_sorted: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_r[1].valid |-> list_r[0].valid && list_r[0].power >= list_r[1].power)
    else $error("%m: peak list out of order");
  // verilog_format: on

endmodule
