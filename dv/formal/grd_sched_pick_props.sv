// Round-robin pick of grd_sched_pick: only channels free to run, and none
// passed over more than once per round, seen at its ports
module grd_sched_pick_props
  import grd_pkg::*;
  import grd_chan_pkg::*;
#(
    parameter int NUM_PORTS = SMALL_PORTS,
    parameter int CPE = SMALL_CHANNELS / SMALL_ENGINES,
    localparam int LOCAL_W = $clog2(CPE),
    localparam int READY_CYCLES = 4
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] i_wr_index,
    input logic [SMP_IDX_W-1:0]                i_time,
    input logic                                i_gate_valid,
    input logic [BLK_IDX_W-1:0]                i_gate_blk,
    input logic [      CPE-1:0]                i_run,
    input logic [      CPE-1:0][BLK_IDX_W-1:0] i_next_blk,
    input logic [      CPE-1:0][   PORT_W-1:0] i_run_port,
    input logic [      CPE-1:0]                i_hold,
    input logic [      CPE-1:0][          1:0] i_queue_count,
    input logic [      CPE-1:0]                i_queue_head_start,
    input logic [      CPE-1:0][BLK_IDX_W-1:0] i_queue_head_blk,
    input logic [      CPE-1:0][   PORT_W-1:0] i_shadow_port,
    input logic                                i_idle,
    input logic                                o_pick_valid,
    input logic [      CPE-1:0]                o_pick,
    input logic [  LOCAL_W-1:0]                o_pick_local,
    input logic [NUM_PORTS-1:0][BLK_IDX_W-1:0] o_lim_blk
);

  logic [CPE-1:0] wants;
  logic [CPE-1:0] free;
  logic [CPE-1:0] wants_r;
  logic [CPE-1:0] hold_r;

  // A channel is free to run when it runs or waits on a START, is not held,
  // and its next block lies below the block limit of its port
  always_comb begin
    for (int l = 0; l < CPE; l++) begin
      logic [BLK_IDX_W-1:0] blk;
      logic [   PORT_W-1:0] port;
      blk = i_run[l] ? i_next_blk[l] : i_queue_head_blk[l];
      port = i_run[l] ? i_run_port[l] : i_shadow_port[l];
      wants[l] = i_run[l] || (i_queue_count[l] != 2'd0 && i_queue_head_start[l]);
      free[l] = wants[l] && !i_hold[l] && 32'(port) < NUM_PORTS &&
          blk < o_lim_blk[port[$clog2(NUM_PORTS)-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    wants_r <= wants;
    hold_r  <= i_hold;
  end

  // verilog_format: off
  a_pick_form: assert property (@(posedge i_clk)
      !i_rst_n || ((o_pick & (o_pick - 1'b1)) == '0 && (i_idle || o_pick == '0)
        && (o_pick == '0 || o_pick[o_pick_local])))
    else $error("%m: pick not one channel, not while idle, or its number wrong");
  a_pick_wanted: assert property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || (o_pick & ~(wants_r & ~hold_r)) == '0)
    else $error("%m: picked a channel that was held or had nothing to run");
  // verilog_format: on

  // Per channel: cycles free in a row since its last pick, and picks of other
  // channels in that time
  for (genvar l = 0; l < CPE; l++) begin : g_channel
    logic [2:0] free_r;
    logic [$clog2(CPE+1)-1:0] passed_r;
    logic ready;

    assign ready = free_r == 3'(READY_CYCLES);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !free[l] || o_pick[l]) begin
        free_r   <= '0;
        passed_r <= '0;
      end else begin
        if (!ready) begin
          free_r <= free_r + 1'b1;
        end
        if (ready && o_pick != '0) begin
          passed_r <= passed_r + 1'b1;
        end
      end
    end

    // verilog_format: off
    a_offered: assert property (@(posedge i_clk)
        !i_rst_n || !(ready && free[l]) || o_pick_valid)
      else $error("%m: channel free to run but no pick offered");
    a_no_starving: assert property (@(posedge i_clk)
        !i_rst_n || passed_r < CPE)
      else $error("%m: channel passed over for a whole round");
    c_last_of_round: cover property (@(posedge i_clk)
        i_rst_n && o_pick[l] && passed_r == CPE - 1);
    // verilog_format: on
  end

endmodule
