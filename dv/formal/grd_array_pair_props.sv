// Rounds of grd_array_pair seen at its ports: every slot of a round carries
// one tag and one index, a round fills its frame, and the rounds of one up
// period follow one index apart. The count for the time base starts from T
// only once the enabling guard has run out.
module grd_array_pair_props
  import grd_pkg::*;
#(
    parameter int NUM_PORTS    = SMALL_PORTS,
    parameter int ENABLE_GUARD = 16
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [   PORT_W-1:0] i_slot,
    input logic [SMP_IDX_W-1:0] i_time,
    input logic                 o_emit_valid,
    input logic                 o_emit_first,
    input logic [    TAG_W-1:0] o_emit_tag,
    input logic [SMP_IDX_W-1:0] o_emit_index,
    input logic                 o_active,
    input logic                 o_time_valid,
    input logic [SMP_IDX_W-1:0] o_time
);

  localparam int ACTIVE_W = $clog2(ENABLE_GUARD + 1);

  logic                 prev_valid_r;
  logic [    TAG_W-1:0] prev_tag_r;
  logic [SMP_IDX_W-1:0] prev_index_r;
  logic                 last_valid_r;
  logic [SMP_IDX_W-1:0] last_index_r;
  logic                 round_start;
  logic                 in_round;
  logic                 beyond;

  // Cycles since the head left the off state, and T a cycle back
  logic [ ACTIVE_W-1:0] active_cycles_r;
  logic                 time_seen_r;
  logic [SMP_IDX_W-1:0] time_in_r;

  always_ff @(posedge i_clk) begin
    prev_valid_r <= i_rst_n && o_emit_valid;
    prev_tag_r   <= o_emit_tag;
    prev_index_r <= o_emit_index;
  end

  // Index of the last round of the up period
  assign round_start = o_emit_valid && i_slot == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (round_start) begin
      last_valid_r <= 1'b1;
      last_index_r <= o_emit_index;
    end
  end

  // First count for the time base of an array period
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_active) begin
      active_cycles_r <= '0;
      time_seen_r     <= 1'b0;
    end else begin
      if (active_cycles_r != ACTIVE_W'(ENABLE_GUARD)) begin
        active_cycles_r <= active_cycles_r + ACTIVE_W'(1);
      end
      if (o_time_valid) begin
        time_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    time_in_r <= i_time;
  end

  assign in_round = i_slot != '0 && 32'(i_slot) < NUM_PORTS;
  assign beyond   = 32'(i_slot) >= NUM_PORTS;

  // verilog_format: off
  p_round_one_tag: assert property (@(posedge i_clk)
      !i_rst_n || !o_emit_valid || !in_round
        || (prev_valid_r && o_emit_tag == prev_tag_r && o_emit_index == prev_index_r))
    else $error("%m: slots of one round with two tags or indexes");
  p_round_whole: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || !in_round || o_emit_valid == prev_valid_r)
    else $error("%m: round that does not fill its frame");
  p_round_index_step: assert property (@(posedge i_clk)
      !i_rst_n || !round_start || o_emit_first
        || (last_valid_r && o_emit_index == last_index_r + SMP_IDX_W'(1)))
    else $error("%m: round of an up period not one index after the last");
  p_round_in_frame: assert property (@(posedge i_clk)
      !i_rst_n || !beyond || !o_emit_valid)
    else $error("%m: round sample in the slot of an absent port");
  p_time_after_guard: assert property (@(posedge i_clk)
      !i_rst_n || !o_time_valid || time_seen_r
        || (o_active && active_cycles_r == ACTIVE_W'(ENABLE_GUARD) && o_time == time_in_r))
    else $error("%m: count for the time base taken from T before the enabling guard ran out");
  // verilog_format: on

endmodule
