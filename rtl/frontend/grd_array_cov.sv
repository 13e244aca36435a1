// Sample covariance of the reduced elements over a window of rounds,
// double-buffered for the host
module grd_array_cov
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int NUM_PAIRS = NUM_PORTS * (NUM_PORTS + 1) / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Round taken, the cycle after its transfer
    input logic                                  i_round,
    input logic                                  i_round_erased,
    input logic signed [NUM_PORTS-1:0][XA_W-1:0] i_xa_i,
    input logic signed [NUM_PORTS-1:0][XA_W-1:0] i_xa_q,

    input logic [COV_WINDOW_W-1:0] i_window,
    input logic                    i_restart,

    output logic signed [NUM_PAIRS-1:0][COV_W-1:0] o_bank_re,
    output logic signed [NUM_PAIRS-1:0][COV_W-1:0] o_bank_im,
    output logic        [         31:0]            o_seq
);

  localparam int PROD_W = 2 * XA_W;
  localparam int TERM_W = PROD_W + 1;

  logic                           term_valid_r;
  logic signed [      TERM_W-1:0] term_re_r    [NUM_PAIRS];
  logic signed [      TERM_W-1:0] term_im_r    [NUM_PAIRS];
  logic signed [       COV_W-1:0] sum_re_r     [NUM_PAIRS];
  logic signed [       COV_W-1:0] sum_im_r     [NUM_PAIRS];
  logic        [COV_WINDOW_W-1:0] count_r;

  // Products x_k conj(x_l)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= i_round && !i_round_erased;
    end
  end

  // Pair (k, l) with k <= l takes number k (2P - k + 1) / 2 + l - k, row by row
  for (genvar k = 0; k < NUM_PORTS; k++) begin : g_row
    for (genvar l = k; l < NUM_PORTS; l++) begin : g_pair
      localparam int PAIR = k * (2 * NUM_PORTS - k + 1) / 2 + l - k;

      always_ff @(posedge i_clk) begin
        term_re_r[PAIR] <= TERM_W'($signed(
            i_xa_i[k]
        ) * $signed(
            i_xa_i[l]
        )) + TERM_W'($signed(
            i_xa_q[k]
        ) * $signed(
            i_xa_q[l]
        ));
        if (k == l) begin
          term_im_r[PAIR] <= '0;
        end else begin
          term_im_r[PAIR] <= TERM_W'($signed(i_xa_q[k]) * $signed(i_xa_i[l])) -
              TERM_W'($signed(i_xa_i[k]) * $signed(i_xa_q[l]));
        end
      end
    end
  end

  // Running sums and the window
  logic take;
  logic window_end;
  assign take       = term_valid_r && i_window != '0 && !i_restart;
  assign window_end = take && count_r + COV_WINDOW_W'(1) >= i_window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_window == '0) begin
      count_r <= '0;
    end else if (take) begin
      count_r <= window_end ? '0 : count_r + COV_WINDOW_W'(1);
    end
  end

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_sum
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_restart || i_window == '0) begin
        sum_re_r[p] <= '0;
        sum_im_r[p] <= '0;
      end else if (take) begin
        sum_re_r[p] <= window_end ? '0 : sum_re_r[p] + COV_W'(term_re_r[p]);
        sum_im_r[p] <= window_end ? '0 : sum_im_r[p] + COV_W'(term_im_r[p]);
      end
    end
  end

  // Host bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bank_re <= '0;
      o_bank_im <= '0;
      o_seq     <= '0;
    end else if (window_end) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        o_bank_re[p] <= sum_re_r[p] + COV_W'(term_re_r[p]);
        o_bank_im[p] <= sum_im_r[p] + COV_W'(term_im_r[p]);
      end
      o_seq <= o_seq + 32'd1;
    end
  end

  // Covariance checks
  // verilog_format: off
  a_count_in_window: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r < i_window ##1 $stable(i_window) |-> count_r < i_window)
    else $error("%m: round count past the window");
  // verilog_format: on

endmodule
