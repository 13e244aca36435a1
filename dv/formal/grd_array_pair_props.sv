// Rounds of grd_array_pair seen at its ports: every slot of a round carries
// one tag and one index, and a round fills its frame
module grd_array_pair_props
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = SMALL_PORTS
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [   PORT_W-1:0] i_slot,
    input logic                 o_emit_valid,
    input logic [    TAG_W-1:0] o_emit_tag,
    input logic [SMP_IDX_W-1:0] o_emit_index
);

  logic                 prev_valid_r;
  logic [    TAG_W-1:0] prev_tag_r;
  logic [SMP_IDX_W-1:0] prev_index_r;
  logic                 in_round;
  logic                 beyond;

  always_ff @(posedge i_clk) begin
    prev_valid_r <= i_rst_n && o_emit_valid;
    prev_tag_r   <= o_emit_tag;
    prev_index_r <= o_emit_index;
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
  p_round_in_frame: assert property (@(posedge i_clk)
      !i_rst_n || !beyond || !o_emit_valid)
    else $error("%m: round sample in the slot of an absent port");
  // verilog_format: on

endmodule
