// Command sources in front of the external command port of the checks
//
// The acquisition hand-off and the command ring share the port, and the
// hand-off goes first when both wait. The chosen command is held in an output
// register, which keeps the source multiplexer off the check path, and its
// verdict is sent back to the source it came from.
module grd_cmd_src
  import grd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Acquisition hand-off
    input  logic     i_handoff_valid,
    output logic     o_handoff_ready,
    input  cmd_t     i_handoff_cmd,
    output cmd_rsp_t o_handoff_rsp,

    // Command ring
    input  logic     i_ring_valid,
    output logic     o_ring_ready,
    input  cmd_t     i_ring_cmd,
    output cmd_rsp_t o_ring_rsp,

    // External command port of the checks
    output logic     o_cmd_valid,
    input  logic     i_cmd_ready,
    output cmd_t     o_cmd,
    input  cmd_rsp_t i_cmd_rsp
);

  logic out_valid_r;
  logic out_ring_r;
  cmd_t out_cmd_r;
  logic owed_r;
  logic owed_ring_r;
  logic take_handoff;
  logic take_ring;
  logic out_fire;

  // Priority: hand-off, then ring, one command in the register at a time
  assign o_handoff_ready = i_rst_n && !out_valid_r;
  assign o_ring_ready    = i_rst_n && !out_valid_r && !i_handoff_valid;
  assign take_handoff    = i_handoff_valid && o_handoff_ready;
  assign take_ring       = i_ring_valid && o_ring_ready;
  assign out_fire        = out_valid_r && i_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_ring_r  <= 1'b0;
      owed_r      <= 1'b0;
      owed_ring_r <= 1'b0;
    end else begin
      if (take_handoff || take_ring) begin
        out_valid_r <= 1'b1;
        out_ring_r  <= take_ring;
      end else if (out_fire) begin
        out_valid_r <= 1'b0;
      end

      // The checks answer each command before they take the next one
      if (out_fire) begin
        owed_r      <= 1'b1;
        owed_ring_r <= out_ring_r;
      end else if (i_cmd_rsp.valid) begin
        owed_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_handoff) begin
      out_cmd_r <= i_handoff_cmd;
    end else if (take_ring) begin
      out_cmd_r <= i_ring_cmd;
    end
  end

  // Verdicts back to their source
  always_comb begin
    o_handoff_rsp       = i_cmd_rsp;
    o_ring_rsp          = i_cmd_rsp;
    o_handoff_rsp.valid = i_cmd_rsp.valid && !owed_ring_r;
    o_ring_rsp.valid    = i_cmd_rsp.valid && owed_ring_r;
  end

  assign o_cmd_valid = out_valid_r;
  assign o_cmd       = out_cmd_r;

  // Handshakes and verdict routing
  // verilog_format: off
  a_cmd_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_cmd_valid && !i_cmd_ready |=> !i_rst_n || o_cmd_valid && $stable(o_cmd))
    else $error("%m: command withdrawn or changed before the checks took it");
  a_handoff_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_handoff_valid && o_handoff_ready |-> !take_ring)
    else $error("%m: ring taken ahead of a waiting hand-off command");
  a_verdict_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_rsp.valid |-> owed_r)
    else $error("%m: verdict with no command owed one");
  a_one_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_fire |-> !owed_r || i_cmd_rsp.valid)
    else $error("%m: command taken while the verdict of the last one is owed");
  // verilog_format: on

endmodule
