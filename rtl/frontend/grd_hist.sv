// Input-code histogram of one port, published to the host once per window
//
// Each real sample adds its I code and its Q code to 16 working bins. When the
// window's last sample arrives, the bins including that sample are copied to
// the host bank, the sequence number steps and counting restarts from zero.
module grd_hist
  import grd_pkg::*;
#(
    parameter int WINDOW_W = 24
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    input  logic [    RAW_W-1:0]                 i_code_i,
    input  logic [    RAW_W-1:0]                 i_code_q,
    input  logic [ WINDOW_W-1:0]                 i_window,
    output logic [HIST_BINS-1:0][HIST_CNT_W-1:0] o_bins,
    output logic [         31:0]                 o_seq
);

  logic [HIST_BINS-1:0][HIST_CNT_W-1:0] work_r;
  logic [HIST_BINS-1:0][HIST_CNT_W-1:0] work_nxt;
  logic [HIST_BINS-1:0][HIST_CNT_W-1:0] bank_r;
  logic [ WINDOW_W-1:0]                 count_r;
  logic [   WINDOW_W:0]                 count_inc;
  logic                                 enabled_r;
  logic                                 window_end_r;
  logic                                 take;
  logic [         31:0]                 seq_r;

  assign take      = i_valid && enabled_r;
  assign count_inc = {1'b0, count_r} + (WINDOW_W + 1)'(1);

  // Window end, decided a cycle ahead
  // A port's samples are at least four cycles apart, so the registered compare
  // always sees the count left by the previous sample.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r    <= 1'b0;
      window_end_r <= 1'b0;
    end else begin
      enabled_r    <= i_window != '0;
      window_end_r <= count_inc >= {1'b0, i_window};
    end
  end

  // Bin increments, two per sample
  always_comb begin
    for (int k = 0; k < HIST_BINS; k++) begin
      work_nxt[k] = work_r[k] + HIST_CNT_W'(i_code_i == RAW_W'(k))
                  + HIST_CNT_W'(i_code_q == RAW_W'(k));
    end
  end

  // Working bins and window count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_r  <= '0;
      count_r <= '0;
    end else if (take && window_end_r) begin
      work_r  <= '0;
      count_r <= '0;
    end else if (take) begin
      work_r  <= work_nxt;
      count_r <= count_inc[WINDOW_W-1:0];
    end
  end

  // Host bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= '0;
      seq_r  <= '0;
    end else if (take && window_end_r) begin
      bank_r <= work_nxt;
      seq_r  <= seq_r + 32'd1;
    end
  end

  assign o_bins = bank_r;
  assign o_seq  = seq_r;

  // Window checks
  // verilog_format: off
  a_count_in_window: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |=> count_r == '0 || $past(count_r) + WINDOW_W'(1) == count_r)
    else $error("%m: window count skipped");
  a_publish_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && window_end_r |=> seq_r == $past(seq_r) + 32'd1 && count_r == '0)
    else $error("%m: window end not published");
  a_sample_spacing: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |=> !i_valid [* 3])
    else $error("%m: samples of one port closer than four cycles");
  a_idle_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !take |=> $stable(work_r) && $stable(bank_r) && $stable(seq_r))
    else $error("%m: histogram changed without a sample");
  // verilog_format: on

endmodule
