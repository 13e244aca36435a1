// Rounds of grd_array_pair seen at its ports: every slot of a round carries
// one tag and one index, a round fills its frame, and the rounds of one up
// period follow one index apart
module grd_array_pair_props
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = SMALL_PORTS
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [   PORT_W-1:0] i_slot,
    input logic                 o_emit_valid,
    input logic                 o_emit_first,
    input logic [    TAG_W-1:0] o_emit_tag,
    input logic [SMP_IDX_W-1:0] o_emit_index
);

  logic                 prev_valid_r;
  logic [    TAG_W-1:0] prev_tag_r;
  logic [SMP_IDX_W-1:0] prev_index_r;
  logic                 last_valid_r;
  logic [SMP_IDX_W-1:0] last_index_r;
  logic                 round_start;
  logic                 in_round;
  logic                 beyond;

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
  // verilog_format: on

endmodule
