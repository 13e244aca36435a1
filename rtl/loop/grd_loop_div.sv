// Normalized discriminator div(n, d) as a pipelined restoring divider
//
// The quotient floor(|n| 2^14 / d) is clamped to 32767 and takes the sign of
// n. We test |n| >= 2d first, which is exactly the case of a quotient past 15
// bits, so the 15 restoring stages that follow never need a 16th bit. Every
// stage holds one compare-and-subtract on the remainder, which stays below 2d.
module grd_loop_div
  import grd_pkg::*;
  import grd_loop_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_valid,
    input logic signed [NUM_W-1:0] i_num,
    input logic        [DEN_W-1:0] i_den,

    output logic                     o_valid,
    output logic signed [DISC_W-1:0] o_quot
);

  localparam int QUOT_BITS = DISC_W - 1;
  localparam int REM_W = DEN_W + 1;
  localparam int DIV_STAGES = QUOT_BITS + 2;
  localparam logic signed [DISC_W-1:0] QUOT_MAX = {1'b0, {QUOT_BITS{1'b1}}};

  // Per-stage operands: remainder, divisor, quotient bits so far and flags
  logic        [  DIV_STAGES:0] valid_r;
  logic        [     REM_W-1:0] rem_r      [1:DIV_STAGES-1];
  logic        [     DEN_W-1:0] den_r      [0:DIV_STAGES-1];
  logic        [ QUOT_BITS-1:0] quot_r     [1:DIV_STAGES-1];
  logic        [DIV_STAGES-1:0] negative_r;
  logic        [DIV_STAGES-1:0] zero_r;
  logic        [DIV_STAGES-1:1] clamp_r;
  logic signed [    DISC_W-1:0] result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DIV_STAGES-1:0], i_valid};
    end
  end

  // Magnitude and sign of the numerator
  logic [NUM_W-1:0] num_mag;
  assign num_mag = i_num < 0 ? NUM_W'(-i_num) : NUM_W'(i_num);

  logic [NUM_W-1:0] mag_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      mag_r         <= num_mag;
      den_r[0]      <= i_den;
      negative_r[0] <= i_num < 0;
      zero_r[0]     <= i_den == '0;
    end
  end

  // Clamp test: |n| >= 2d
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      rem_r[1]      <= REM_W'(mag_r);
      den_r[1]      <= den_r[0];
      quot_r[1]     <= '0;
      negative_r[1] <= negative_r[0];
      zero_r[1]     <= zero_r[0];
      clamp_r[1]    <= (NUM_W + 1)'(mag_r) >= {(NUM_W - DEN_W)'(0), den_r[0], 1'b0};
    end
  end

  // Restoring stages, quotient bit 14 first. The compare is split at bit
  // SPLIT, and the high half is formed both with and without the low half's
  // borrow, so the longest carry chain is half the remainder.
  localparam int SPLIT = REM_W / 2;

  for (genvar s = 1; s < DIV_STAGES - 1; s++) begin : g_stage
    logic [    REM_W-1:0] den;
    logic [      SPLIT:0] low;
    logic [REM_W-SPLIT:0] high;
    logic [REM_W-SPLIT:0] high_borrow;
    logic [REM_W-SPLIT:0] high_used;
    logic                 take;
    logic [    REM_W-1:0] kept;

    assign den         = REM_W'(den_r[s]);
    assign low         = {1'b0, rem_r[s][SPLIT-1:0]} - {1'b0, den[SPLIT-1:0]};
    assign high        = {1'b0, rem_r[s][REM_W-1:SPLIT]} - {1'b0, den[REM_W-1:SPLIT]};
    assign high_borrow = {1'b0, rem_r[s][REM_W-1:SPLIT]} + {1'b1, ~den[REM_W-1:SPLIT]};
    assign high_used   = low[SPLIT] ? high_borrow : high;
    assign take        = !high_used[REM_W-SPLIT];
    assign kept        = take ? {high_used[REM_W-SPLIT-1:0], low[SPLIT-1:0]} : rem_r[s];

    always_ff @(posedge i_clk) begin
      if (valid_r[s]) begin
        rem_r[s+1]      <= kept << 1;
        den_r[s+1]      <= den_r[s];
        quot_r[s+1]     <= {quot_r[s][QUOT_BITS-2:0], take};
        negative_r[s+1] <= negative_r[s];
        zero_r[s+1]     <= zero_r[s];
        clamp_r[s+1]    <= clamp_r[s];
      end
    end
  end

  // Sign, clamp and the zero divisor
  localparam int LAST = DIV_STAGES - 1;
  logic signed [DISC_W-1:0] magnitude;
  assign magnitude = clamp_r[LAST] ? QUOT_MAX : {1'b0, quot_r[LAST]};

  always_ff @(posedge i_clk) begin
    if (valid_r[LAST]) begin
      if (zero_r[LAST]) begin
        result_r <= '0;
      end else begin
        result_r <= negative_r[LAST] ? -magnitude : magnitude;
      end
    end
  end

  assign o_valid = valid_r[DIV_STAGES];
  assign o_quot  = result_r;

  // The last stage needs no remainder
  logic unused_last;
  assign unused_last = ^{rem_r[LAST], den_r[LAST]};

  // Range checks
  // verilog_format: off
  a_remainder_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[2] && !clamp_r[2] && !zero_r[2] |-> rem_r[2] < {den_r[2], 1'b0})
    else $error("%m: remainder at or past twice the divisor");
  // verilog_format: on

endmodule
