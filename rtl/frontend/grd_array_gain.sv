// Beam gains: fixed, or following a leaky average of the beam's output power
module grd_array_gain
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Output power of each beam
    input logic                    i_power_valid,
    input logic [      PORT_W-1:0] i_power_beam,
    input logic [ HIST_SLOT_W-1:0] i_power_slot,
    input logic [GAIN_POWER_W-1:0] i_power,

    // Gain step of one beam from the history slot of round m - 2
    input logic                   i_issue,
    input logic [     PORT_W-1:0] i_issue_beam,
    input logic [HIST_SLOT_W-1:0] i_issue_slot,
    input logic                   i_issue_en,

    // Live settings and commits
    input beam_cfg_t [NUM_PORTS-1:0] i_cfg,
    input logic      [NUM_PORTS-1:0] i_commit,
    input beam_cfg_t [NUM_PORTS-1:0] i_commit_cfg,

    output logic signed [NUM_PORTS-1:0][   BEAM_GAIN_W-1:0] o_gain,
    output logic        [NUM_PORTS-1:0][GAIN_CHANGES_W-1:0] o_changes,
    output logic        [NUM_PORTS-1:0]                     o_limit
);

  localparam int BEAM_W = NUM_PORTS > 1 ? $clog2(NUM_PORTS) : 1;

  logic        [HIST_SLOTS-1:0][     NUM_PORTS-1:0][GAIN_POWER_W-1:0] hist_power_r;
  logic signed [ NUM_PORTS-1:0][   BEAM_GAIN_W-1:0]                   gain_r;
  logic        [ NUM_PORTS-1:0][    GAIN_AVG_W-1:0]                   avg_r;
  logic        [ NUM_PORTS-1:0][GAIN_CHANGES_W-1:0]                   changes_r;

  logic                                                               step_valid_r;
  logic        [    PORT_W-1:0]                                       step_beam_r;
  logic        [GAIN_AVG_W-1:0]                                       step_avg_r;

  function automatic logic signed [BEAM_GAIN_W-1:0] clamp_gain(
      logic signed [BEAM_GAIN_W-1:0] value);
    if (value < BEAM_GAIN_W'(GAIN_MIN)) begin
      return BEAM_GAIN_W'(GAIN_MIN);
    end else if (value > BEAM_GAIN_W'(GAIN_MAX)) begin
      return BEAM_GAIN_W'(GAIN_MAX);
    end else begin
      return value;
    end
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_power_valid) begin
      hist_power_r[i_power_slot][i_power_beam[BEAM_W-1:0]] <= i_power;
    end
  end

  // Average of the round, one beam a cycle
  logic [GAIN_AVG_W-1:0] issue_avg;
  assign issue_avg = avg_r[i_issue_beam[BEAM_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= i_issue && i_issue_en && i_cfg[i_issue_beam[BEAM_W-1:0]].gain_auto && !i_commit[i_issue_beam[BEAM_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    step_beam_r <= i_issue_beam;
    step_avg_r  <= issue_avg - (issue_avg >> GAIN_AVG_SHIFT)
        + GAIN_AVG_W'(hist_power_r[i_issue_slot][i_issue_beam[BEAM_W-1:0]]);
  end

  // Step with hysteresis, and the average rescaled to the new gain
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_beam
    logic take;
    logic go_down;
    logic go_up;
    logic at_min;
    logic at_max;

    assign take    = step_valid_r && step_beam_r == PORT_W'(j) && !i_commit[j];
    assign at_min  = gain_r[j] == BEAM_GAIN_W'(GAIN_MIN);
    assign at_max  = gain_r[j] == BEAM_GAIN_W'(GAIN_MAX);
    assign go_down = step_avg_r >= GAIN_AVG_W'(GAIN_HIGH);
    assign go_up   = step_avg_r < GAIN_AVG_W'(GAIN_LOW);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        gain_r[j]    <= '0;
        avg_r[j]     <= GAIN_AVG_W'(GAIN_START);
        changes_r[j] <= '0;
        o_limit[j]   <= 1'b0;
      end else begin
        o_limit[j] <= take && ((go_down && at_min) || (go_up && at_max));
        if (i_commit[j]) begin
          gain_r[j] <= clamp_gain(i_commit_cfg[j].gain);
          avg_r[j]  <= GAIN_AVG_W'(GAIN_START);
        end else if (take) begin
          if (go_down && !at_min) begin
            gain_r[j]    <= gain_r[j] - BEAM_GAIN_W'(1);
            avg_r[j]     <= step_avg_r >> 2;
            changes_r[j] <= changes_r[j] + GAIN_CHANGES_W'(1);
          end else if (go_up && !at_max) begin
            gain_r[j]    <= gain_r[j] + BEAM_GAIN_W'(1);
            avg_r[j]     <= step_avg_r << 2;
            changes_r[j] <= changes_r[j] + GAIN_CHANGES_W'(1);
          end else begin
            avg_r[j] <= step_avg_r;
          end
        end
      end
    end
  end

  assign o_gain    = gain_r;
  assign o_changes = changes_r;

  // Beam numbers are wider than the beam count in the small build
  logic unused_beam;
  assign unused_beam = ^{i_issue_beam, i_power_beam};

  // Gain checks
  // verilog_format: off
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_check
    a_gain_in_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $signed(gain_r[j]) >= BEAM_GAIN_W'(GAIN_MIN) && $signed(gain_r[j]) <= BEAM_GAIN_W'(GAIN_MAX))
      else $error("%m: gain exponent out of range");
    a_rescale_fits: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        step_valid_r && step_beam_r == PORT_W'(j) && step_avg_r < GAIN_AVG_W'(GAIN_LOW)
        |-> step_avg_r < (GAIN_AVG_W'(1) << (GAIN_AVG_W - 2)))
      else $error("%m: average lost bits in its rescale");
  end
  // verilog_format: on

endmodule
