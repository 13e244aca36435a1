// Vectoring CORDIC of the loop engine: magnitude and four-quadrant angle
//
// One tap enters per cycle. The first stage folds the left half-plane onto the
// right by negating the vector and starting the angle at half a cycle, and 24
// rotation stages follow, one add per coordinate each, so the magnitude keeps
// the CORDIC gain of about 1.647 and the factor of 4 of the start. The angle is
// kept as two 16-bit halves, the carry of the low half reaching the high half
// one stage later and the last one folded in at the output. The angle runs one
// stage behind x and y, so the output comes 26 cycles after the input.
module grd_loop_cordic
  import grd_pkg::*;
  import grd_loop_angles_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_valid,
    input logic signed [ACC_W-1:0] i_i,
    input logic signed [ACC_W-1:0] i_q,

    output logic                o_valid,
    output logic [CORDIC_W-1:0] o_mag,
    output logic [ ANGLE_W-1:0] o_angle
);

  localparam int HALF_W = ANGLE_W / 2;
  localparam logic [HALF_W-1:0] HALF_CYCLE = {1'b1, {(HALF_W - 1) {1'b0}}};

  localparam int LAST = CORDIC_STAGES + 1;

  logic        [         LAST:0] valid_r;
  logic signed [   CORDIC_W-1:0] x_r      [CORDIC_STAGES+1];
  logic signed [   CORDIC_W-1:0] y_r      [CORDIC_STAGES+1];
  logic        [CORDIC_STAGES:1] turn_r;
  logic        [CORDIC_STAGES:0] down_x_r;
  logic        [CORDIC_STAGES:0] down_y_r;
  logic        [     HALF_W-1:0] z_low_r  [         LAST+1];
  logic        [     HALF_W-1:0] z_high_r [         LAST+1];
  logic        [            1:0] carry_r  [         LAST+1];
  logic        [   CORDIC_W-1:0] mag_r;

  // Start vector
  logic signed [   CORDIC_W-1:0] x_start;
  logic signed [   CORDIC_W-1:0] y_start;
  logic signed [   CORDIC_W-1:0] y_fold;

  assign x_start = CORDIC_W'(i_i) <<< 2;
  assign y_start = CORDIC_W'(i_q) <<< 2;
  assign y_fold  = i_i < 0 ? -y_start : y_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      z_low_r[0] <= '0;
      carry_r[0] <= '0;
      y_r[0]     <= y_fold;
      if (i_i < 0) begin
        x_r[0]      <= -x_start;
        z_high_r[0] <= HALF_CYCLE;
      end else begin
        x_r[0]      <= x_start;
        z_high_r[0] <= '0;
      end
    end
  end

  // Rotation directions
  // Each stage keeps the sign of its y in two registers of its own, one for the
  // x adders and one for the y adders, taken from the sign bits of the two
  // candidate sums. Driven from the sign bit of the y register itself, or from
  // one register, all 2 x CORDIC_W selects hang on one net in front of the
  // next stage's carry chain, and that path missed the clock in both tops. The
  // two copies reset to different values only so that synthesis cannot join
  // them, or join them with the y register. The reset values are never read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_x_r[0] <= 1'b0;
      down_y_r[0] <= 1'b1;
    end else if (i_valid) begin
      down_x_r[0] <= y_fold[CORDIC_W-1];
      down_y_r[0] <= y_fold[CORDIC_W-1];
    end
  end

  // Rotation stages of x and y. Both directions are added in parallel and the
  // direction registers pick one. The sign is also kept for the angle, which
  // follows one stage behind.
  for (genvar s = 0; s < CORDIC_STAGES; s++) begin : g_stage
    logic signed [CORDIC_W-1:0] x_up;
    logic signed [CORDIC_W-1:0] x_down;
    logic signed [CORDIC_W-1:0] y_up;
    logic signed [CORDIC_W-1:0] y_down;
    logic                       down_nxt;

    assign x_up     = x_r[s] + (y_r[s] >>> s);
    assign y_up     = y_r[s] - (x_r[s] >>> s);
    assign x_down   = x_r[s] - (y_r[s] >>> s);
    assign y_down   = y_r[s] + (x_r[s] >>> s);
    assign down_nxt = down_y_r[s] ? y_down[CORDIC_W-1] : y_up[CORDIC_W-1];

    always_ff @(posedge i_clk) begin
      if (valid_r[s]) begin
        x_r[s+1]    <= down_x_r[s] ? x_down : x_up;
        y_r[s+1]    <= down_y_r[s] ? y_down : y_up;
        turn_r[s+1] <= y_r[s][CORDIC_W-1];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        down_x_r[s+1] <= 1'b0;
        down_y_r[s+1] <= 1'b1;
      end else if (valid_r[s]) begin
        down_x_r[s+1] <= down_nxt;
        down_y_r[s+1] <= down_nxt;
      end
    end
  end

  // Angle stages, each one rotation behind. The pending carry is -1, 0 or +1
  // (2'b11, 2'b00, 2'b01).
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      z_low_r[1]  <= z_low_r[0];
      z_high_r[1] <= z_high_r[0];
      carry_r[1]  <= carry_r[0];
    end
  end

  for (genvar k = 1; k <= CORDIC_STAGES; k++) begin : g_angle
    localparam logic [HALF_W-1:0] ANGLE_LOW = CORDIC_ANGLE[k-1][HALF_W-1:0];
    localparam logic [HALF_W-1:0] ANGLE_HIGH = CORDIC_ANGLE[k-1][ANGLE_W-1:HALF_W];

    logic [  HALF_W:0] low_up;
    logic [  HALF_W:0] low_down;
    logic [HALF_W-1:0] high_up;
    logic [HALF_W-1:0] high_down;
    logic [HALF_W-1:0] carry_in;

    assign carry_in  = HALF_W'($signed(carry_r[k]));
    assign low_up    = {1'b0, z_low_r[k]} + {1'b0, ANGLE_LOW};
    assign low_down  = {1'b0, z_low_r[k]} - {1'b0, ANGLE_LOW};
    assign high_up   = z_high_r[k] + ANGLE_HIGH + carry_in;
    assign high_down = z_high_r[k] - ANGLE_HIGH + carry_in;

    always_ff @(posedge i_clk) begin
      if (valid_r[k]) begin
        if (turn_r[k]) begin
          z_low_r[k+1]  <= low_down[HALF_W-1:0];
          z_high_r[k+1] <= high_down;
          carry_r[k+1]  <= {2{low_down[HALF_W]}};
        end else begin
          z_low_r[k+1]  <= low_up[HALF_W-1:0];
          z_high_r[k+1] <= high_up;
          carry_r[k+1]  <= {1'b0, low_up[HALF_W]};
        end
      end
    end
  end

  // The magnitude waits one stage for the angle
  always_ff @(posedge i_clk) begin
    if (valid_r[CORDIC_STAGES]) begin
      mag_r <= x_r[CORDIC_STAGES];
    end
  end

  assign o_valid = valid_r[LAST];
  assign o_mag   = mag_r;
  assign o_angle = {z_high_r[LAST] + HALF_W'($signed(carry_r[LAST])), z_low_r[LAST]};

  // Range checks
  // verilog_format: off
  for (genvar s = 0; s <= CORDIC_STAGES; s++) begin : g_direction_check
    a_direction: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[s] |-> down_x_r[s] == y_r[s][CORDIC_W-1] && down_y_r[s] == y_r[s][CORDIC_W-1])
      else $error("%m: rotation direction differs from the sign of y");
  end

  a_mag_positive: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> !o_mag[CORDIC_W-1])
    else $error("%m: CORDIC magnitude negative, the coordinates overflowed");
  // verilog_format: on

endmodule
