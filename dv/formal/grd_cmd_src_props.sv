// Priority, delivery and verdict routing of grd_cmd_src, seen at its ports
module grd_cmd_src_props
  import grd_pkg::*;
#(
    parameter  int CHECK_W = $bits(cmd_t),
    localparam int TRACK_W = 3
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_handoff_valid,
    input logic                   o_handoff_ready,
    input cmd_t                   i_handoff_cmd,
    input cmd_rsp_t               o_handoff_rsp,
    input logic                   i_ring_valid,
    input logic                   o_ring_ready,
    input cmd_t                   i_ring_cmd,
    input cmd_rsp_t               o_ring_rsp,
    input logic                   o_cmd_valid,
    input logic                   i_cmd_ready,
    input cmd_t                   o_cmd,
    input cmd_rsp_t               i_cmd_rsp,
    input logic     [TRACK_W-1:0] i_track
);

  logic               take_handoff;
  logic               take_ring;
  logic               take;
  logic [CHECK_W-1:0] taken_cmd;
  logic               fire;
  logic [TRACK_W-1:0] taken_r;
  logic [TRACK_W-1:0] fired_r;
  logic [TRACK_W-1:0] track_r;
  logic               tracked_r;
  logic               tracked_ring_r;
  logic [CHECK_W-1:0] tracked_cmd_r;
  logic               owed_r;
  logic               owed_ring_r;

  assign take_handoff = i_handoff_valid && o_handoff_ready;
  assign take_ring    = i_ring_valid && o_ring_ready;
  assign take         = take_handoff || take_ring;
  assign taken_cmd    = take_handoff ? i_handoff_cmd[CHECK_W-1:0] : i_ring_cmd[CHECK_W-1:0];
  assign fire         = o_cmd_valid && i_cmd_ready;

  // Environment: the checks answer every command they take exactly once, and
  // take the next one no earlier than the cycle of that verdict
  // verilog_format: off
  am_verdict_owed: assume property (@(posedge i_clk)
      !i_rst_n || !i_cmd_rsp.valid || owed_r);
  am_one_owed: assume property (@(posedge i_clk)
      !i_rst_n || !fire || !owed_r || i_cmd_rsp.valid);
  // verilog_format: on

  // The tracked command is the one taken when the take count equals track_r
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
`ifdef SYNTHESIS
      track_r <= i_track;
`else
      track_r <= TRACK_W'($urandom);
`endif
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r   <= '0;
      fired_r   <= '0;
      tracked_r <= 1'b0;
      owed_r    <= 1'b0;
    end else begin
      taken_r   <= taken_r + TRACK_W'(take);
      fired_r   <= fired_r + TRACK_W'(fire);
      tracked_r <= (tracked_r && !(fire && fired_r == track_r)) || (take && taken_r == track_r);
      owed_r    <= fire || (owed_r && !i_cmd_rsp.valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && taken_r == track_r) begin
      tracked_cmd_r  <= taken_cmd;
      tracked_ring_r <= take_ring;
    end
    if (fire && fired_r == track_r) begin
      owed_ring_r <= tracked_ring_r;
    end else if (fire) begin
      owed_ring_r <= 1'b0;
    end
  end

  // verilog_format: off
  a_handoff_first: assert property (@(posedge i_clk)
      !i_rst_n || !(take_ring && i_handoff_valid))
    else $error("%m: ring command taken while a hand-off command waits");
  a_delivered: assert property (@(posedge i_clk)
      !i_rst_n || !(fire && fired_r == track_r) || (tracked_r && o_cmd[CHECK_W-1:0] == tracked_cmd_r))
    else $error("%m: command lost, duplicated, reordered or changed");
  a_no_phantom: assert property (@(posedge i_clk)
      !i_rst_n || !o_cmd_valid || taken_r != fired_r)
    else $error("%m: command offered that no source gave");
  a_ready_when_free: assert property (@(posedge i_clk)
      !i_rst_n || o_handoff_ready == (taken_r == fired_r))
    else $error("%m: hand-off refused with the register free, or taken when it is not");
  a_verdict_routed: assert property (@(posedge i_clk)
      !i_rst_n || !(i_cmd_rsp.valid && fired_r - 1'b1 == track_r)
        || (o_ring_rsp.valid == owed_ring_r && o_handoff_rsp.valid == !owed_ring_r))
    else $error("%m: verdict sent to the wrong source");
  a_verdict_once: assert property (@(posedge i_clk)
      !i_rst_n || ((o_ring_rsp.valid || o_handoff_rsp.valid) == i_cmd_rsp.valid
        && !(o_ring_rsp.valid && o_handoff_rsp.valid) && o_ring_rsp.reject == i_cmd_rsp.reject && o_handoff_rsp.reject == i_cmd_rsp.reject))
    else $error("%m: verdict lost, doubled or changed on its way back");

  c_ring_after_handoff: cover property (@(posedge i_clk)
      i_rst_n && take_ring && taken_r == track_r && fired_r == 3'd2);
  c_ring_verdict: cover property (@(posedge i_clk)
      i_rst_n && o_ring_rsp.valid && fired_r - 1'b1 == track_r && track_r == 3'd3);
  // verilog_format: on

endmodule
