// Record accounting, burst form and ring room of grd_ring_writer, seen at its ports
module grd_ring_writer_props
  import grd_pkg::*;
#(
    parameter int BEATS = DUMP_BEATS,
    parameter int MAX_OUTSTANDING = 8,
    parameter int OWED_W = 4,
    localparam int BEAT_W = $clog2(BEATS) + 1,
    localparam int COUNT_W = 5
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input ring_cfg_t                     i_cfg,
    input logic                          i_clear,
    input logic                          i_rec_valid,
    input logic                          o_rec_ready,
    input logic                          o_aw_valid,
    input logic                          i_aw_ready,
    input logic         [AXI_ADDR_W-1:0] o_aw_addr,
    input logic                          o_w_valid,
    input logic                          i_w_ready,
    input logic                          o_w_last,
    input logic                          i_b_valid,
    input logic         [           1:0] i_b_resp,
    input ring_status_t                  o_status,
    input logic                          o_full,

    // Issue pointer, bursts owed and responses to ignore inside, for the room
    // proof
    input logic [$bits(i_cfg.rptr)-1:0] i_issue_ptr,
    input logic [           OWED_W-1:0] i_owed,
    input logic [           OWED_W-1:0] i_ignore
);

  localparam int PTR_W = $bits(i_cfg.rptr);
  localparam logic [PTR_W-1:0] REC_BYTES = PTR_W'(BEATS * AXI_DATA_W / 8);
  localparam logic [PTR_W-1:0] ALL_ONES = '1;

  logic      [        4:0] size_log2;
  logic      [  PTR_W-1:0] mask;
  logic      [  PTR_W-1:0] rptr;
  logic      [  PTR_W-1:0] offset;
  logic      [  PTR_W-1:0] unread;
  logic                    take;
  logic                    relayout;
  logic                    aw_fire;
  logic                    w_fire;
  logic      [COUNT_W-1:0] taken_r;
  logic      [COUNT_W-1:0] aws_r;
  logic      [COUNT_W-1:0] wlasts_r;
  logic      [COUNT_W-1:0] bs_r;
  logic      [COUNT_W-1:0] to_aw;
  logic      [COUNT_W-1:0] to_w;
  logic      [ BEAT_W-1:0] beat_r;
  logic                    stale_r;
  logic                    b_error;
  logic                    restart;
  logic                    steady_r;
  logic                    steady;
  logic                    sized;
  logic      [ OWED_W-1:0] live;
  logic      [  PTR_W-1:0] live_bytes;
  ring_cfg_t               cfg_r;

  assign size_log2 = i_cfg.size_log2 < 5'd12 ? 5'd12 : i_cfg.size_log2 > 5'd24 ? 5'd24
      : i_cfg.size_log2;
  assign mask = ~(ALL_ONES << size_log2);
  assign rptr = i_cfg.rptr & mask;
  assign offset = PTR_W'(o_aw_addr) & mask;
  assign unread = (o_status.wptr - rptr) & mask;
  assign take = i_rec_valid && o_rec_ready;
  assign relayout = i_clear || i_cfg.size_log2 != cfg_r.size_log2;
  assign aw_fire = o_aw_valid && i_aw_ready;
  assign w_fire = o_w_valid && i_w_ready;

  // Records taken, less those dropped, less those whose AW or last W is done
  assign to_aw = taken_r - COUNT_W'(o_status.drops) - aws_r;
  assign to_w = taken_r - COUNT_W'(o_status.drops) - wlasts_r;

  // A CLEAR or an error response restarts the ring at WPTR, and the
  // responses still owed are then ignored
  assign b_error = i_b_valid && i_ignore == '0 && i_b_resp != AXI_RESP_OKAY;
  assign restart = relayout || b_error;

  // Records issued since, and not yet answered, sit in ring order from WPTR
  // on, so the one waiting for its AW is the last of them. This holds while
  // the size has not changed since reset, outside the cycle of a CLEAR.
  assign sized = steady_r && i_cfg.size_log2 == cfg_r.size_log2;
  assign steady = steady_r && !relayout;
  assign live = i_owed - i_ignore;
  assign live_bytes = PTR_W'(live) * REC_BYTES;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r  <= '0;
      aws_r    <= '0;
      wlasts_r <= '0;
      bs_r     <= '0;
      beat_r   <= '0;
      stale_r  <= 1'b0;
      steady_r <= 1'b1;
    end else begin
      if (i_cfg.size_log2 != cfg_r.size_log2) begin
        steady_r <= 1'b0;
      end
      taken_r  <= taken_r + COUNT_W'(take);
      aws_r    <= aws_r + COUNT_W'(aw_fire);
      wlasts_r <= wlasts_r + COUNT_W'(w_fire && o_w_last);
      bs_r     <= bs_r + COUNT_W'(i_b_valid);
      if (w_fire) begin
        beat_r <= o_w_last ? '0 : beat_r + 1'b1;
      end

      // A record staged before a restart keeps its old address
      if (aw_fire) begin
        stale_r <= restart && take;
      end else if (restart && (take || to_aw != '0)) begin
        stale_r <= 1'b1;
      end
    end
    cfg_r <= i_cfg;
  end

  // Environment: the register reset values after reset, responses only for
  // bursts complete on AW and W, CLEAR only while disabled, and RPTR moved by
  // the host only across records that WPTR has passed
  // verilog_format: off
  am_reset_values: assume property (@(posedge i_clk)
      !i_rst_n || $past(i_rst_n) || (i_cfg.rptr == '0 && !i_cfg.enable));
  am_response_owed: assume property (@(posedge i_clk)
      !i_rst_n || !i_b_valid || (aws_r != bs_r && wlasts_r != bs_r));
  am_clear_disabled: assume property (@(posedge i_clk)
      !i_rst_n || !i_clear || !i_cfg.enable);
  am_rptr_read: assume property (@(posedge i_clk)
      !i_rst_n || !$past(i_rst_n) || (i_cfg.rptr == cfg_r.rptr)
        || (i_clear || $past(i_clear) ? i_cfg.rptr == '0
          : ((i_cfg.rptr - cfg_r.rptr) & mask) <= ((o_status.wptr - cfg_r.rptr) & mask)));
  // verilog_format: on

  // verilog_format: off
  a_one_aw: assert property (@(posedge i_clk)
      !i_rst_n || (to_aw <= COUNT_W'(1) && (!o_aw_valid || to_aw == COUNT_W'(1))))
    else $error("%m: record lost, written twice or written without being taken (AW)");
  a_one_w: assert property (@(posedge i_clk)
      !i_rst_n || (to_w <= COUNT_W'(1) && (!o_w_valid || to_w == COUNT_W'(1))))
    else $error("%m: record lost, written twice or written without being taken (W)");
  a_burst_beats: assert property (@(posedge i_clk)
      !i_rst_n || !o_w_valid || (o_w_last == (beat_r == BEAT_W'(BEATS - 1))))
    else $error("%m: burst not of BEATS beats");
  a_room: assert property (@(posedge i_clk)
      !i_rst_n || !steady || !aw_fire || stale_r
        || (((offset - rptr) & mask) >= unread && ((offset - rptr) & mask) + REC_BYTES <= mask))
    else $error("%m: record written over unread records or into the free slot");
  a_room_later: assert property (@(posedge i_clk)
      !i_rst_n || steady_r || !aw_fire || stale_r || relayout
        || (((offset - rptr) & mask) >= unread && ((offset - rptr) & mask) + REC_BYTES <= mask))
    else $error("%m: record written over unread records or into the free slot");
  a_room_owed: assert property (@(posedge i_clk)
      !i_rst_n || (32'(i_owed) <= MAX_OUTSTANDING && i_ignore <= i_owed
        && taken_r - COUNT_W'(o_status.drops) - bs_r == COUNT_W'(i_owed)
        && aws_r - bs_r <= COUNT_W'(i_owed) && wlasts_r - bs_r <= COUNT_W'(i_owed)))
    else $error("%m: bursts owed differ from the records issued less those answered");
  a_room_issue: assert property (@(posedge i_clk)
      !i_rst_n || !sized || ((i_issue_ptr - o_status.wptr) & mask) == (live_bytes & mask))
    else $error("%m: issue pointer not WPTR plus the records in flight");
  a_room_free: assert property (@(posedge i_clk)
      !i_rst_n || !steady || o_full || ((i_issue_ptr - rptr) & mask) <= mask - REC_BYTES)
    else $error("%m: room offered with no free record slot");
  a_room_order: assert property (@(posedge i_clk)
      !i_rst_n || !sized || !o_aw_valid || stale_r
        || (live != '0 && offset == ((o_status.wptr + live_bytes - REC_BYTES) & mask)))
    else $error("%m: staged record not at the end of the records in flight");
  a_room_fill: assert property (@(posedge i_clk)
      !i_rst_n || !steady || 32'(unread) + 32'(live_bytes) <= 32'(mask))
    else $error("%m: unread and issued records fill the ring");

  c_written_past_read: cover property (@(posedge i_clk)
      i_rst_n && aw_fire && !stale_r && rptr != '0 && unread != '0);
  c_disabled_drop: cover property (@(posedge i_clk)
      i_rst_n && take && !i_cfg.enable && to_aw == COUNT_W'(1));
`ifndef SYNTHESIS
  // A full ring takes more records than a shallow cover trace holds
  c_full_drop: cover property (@(posedge i_clk)
      i_rst_n && take && i_cfg.enable && o_full);
`endif
  // verilog_format: on

endmodule
