// Record writer of one memory ring
//
// A record is checked against the ring when it is offered: a disabled or full
// ring drops and counts it, otherwise it is staged and written as one INCR
// burst of BEATS beats at the ring's issue pointer. Records in flight count as
// occupied. The write pointer advances in record order on each OKAY response,
// and an error response stops the ring and makes the writer ignore every
// response still owed, because those records must not advance the pointer.
module grd_ring_writer
  import grd_pkg::*;
#(
    parameter int BEATS = DUMP_BEATS,
    parameter int MAX_OUTSTANDING = 8,
    localparam int OWED_W = $clog2(MAX_OUTSTANDING + 1),
    localparam int BEAT_W = $clog2(BEATS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring settings
    input ring_cfg_t i_cfg,
    input logic      i_clear,

    // Records
    input  logic                             i_rec_valid,
    output logic                             o_rec_ready,
    input  logic [BEATS-1:0][AXI_DATA_W-1:0] i_rec,

    // Burst out, granted by the DMA
    output logic                  o_req,
    output logic                  o_aw_valid,
    input  logic                  i_aw_ready,
    output logic [AXI_ADDR_W-1:0] o_aw_addr,
    output logic                  o_w_valid,
    input  logic                  i_w_ready,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic                  o_w_last,

    // Write responses of this ring's ID
    input logic       i_b_valid,
    input logic [1:0] i_b_resp,

    // Status
    output ring_status_t       o_status,
    output logic               o_full,
    output logic         [1:0] o_resp,
    output logic               o_evt_thresh,
    output logic               o_evt_stop
);

  localparam int PTR_W = $bits(i_cfg.rptr);
  localparam logic [PTR_W-1:0] REC_BYTES = PTR_W'(BEATS * AXI_DATA_W / 8);
  localparam logic [PTR_W-1:0] ALL_ONES = '1;
  localparam logic [4:0] SIZE_LOG2_MIN = 5'd12;
  localparam logic [4:0] SIZE_LOG2_MAX = 5'd24;
  localparam logic [OWED_W-1:0] OWED_MAX = OWED_W'(MAX_OUTSTANDING);

  // Pointer arithmetic modulo the ring size
  logic [     PTR_W-1:0]                 mask;
  logic [AXI_ADDR_W-1:0]                 base;
  logic [     PTR_W-1:0]                 rptr;
  logic [     PTR_W-1:0]                 fill_nxt;
  logic                                  room_r;

  logic                                  stage_valid_r;
  logic [     BEATS-1:0][AXI_DATA_W-1:0] stage_r;
  logic [AXI_ADDR_W-1:0]                 aw_addr_r;
  logic                                  aw_done_r;
  logic                                  w_done_r;
  logic [    BEAT_W-1:0]                 beat_r;
  logic [     PTR_W-1:0]                 issue_ptr_r;
  logic [     PTR_W-1:0]                 issue_ptr_nxt;
  logic [     PTR_W-1:0]                 wptr_r;
  logic [     PTR_W-1:0]                 wptr_nxt;
  logic [    OWED_W-1:0]                 owed_r;
  logic [    OWED_W-1:0]                 owed_nxt;
  logic [    OWED_W-1:0]                 ignore_r;
  logic [    OWED_W-1:0]                 ignore_nxt;
  logic                                  error_r;
  logic                                  error_nxt;
  logic [           1:0]                 resp_r;
  logic [          31:0]                 drops_r;
  logic                                  advance_r;
  logic                                  enable_seen_r;

  logic                                  drop;
  logic [           4:0]                 size_log2;
  logic                                  take;
  logic                                  aw_fire;
  logic                                  w_fire;
  logic                                  w_last_fire;
  logic                                  aw_done;
  logic                                  w_done;
  logic                                  stage_free;
  logic                                  b_ignore;
  logic                                  b_okay;
  logic                                  b_error;
  logic                                  reenable;
  logic [     PTR_W-1:0]                 wfill;

  // Sizes outside 12 to 24 act as the nearer limit
  assign size_log2 = i_cfg.size_log2 < SIZE_LOG2_MIN ? SIZE_LOG2_MIN
      : i_cfg.size_log2 > SIZE_LOG2_MAX ? SIZE_LOG2_MAX : i_cfg.size_log2;
  assign mask = ~(ALL_ONES << size_log2);
  assign base = i_cfg.base & ~AXI_ADDR_W'(mask);
  assign rptr = i_cfg.rptr & mask;

  // Record intake
  assign drop = !i_cfg.enable || !room_r;
  assign o_rec_ready = drop || (!stage_valid_r && owed_r != OWED_MAX);
  assign take = i_rec_valid && !drop && !stage_valid_r && owed_r != OWED_MAX;

  // Burst handshakes
  assign aw_fire = o_aw_valid && i_aw_ready;
  assign w_fire = o_w_valid && i_w_ready;
  assign w_last_fire = w_fire && o_w_last;
  assign aw_done = aw_done_r || aw_fire;
  assign w_done = w_done_r || w_last_fire;
  assign stage_free = stage_valid_r && aw_done && w_done;

  assign o_req = stage_valid_r;
  assign o_aw_valid = stage_valid_r && !aw_done_r;
  assign o_aw_addr = aw_addr_r;
  assign o_w_valid = stage_valid_r && !w_done_r;
  assign o_w_data = stage_r[0];
  assign o_w_last = beat_r == BEAT_W'(BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      aw_done_r     <= 1'b0;
      w_done_r      <= 1'b0;
      beat_r        <= '0;
    end else begin
      if (take) begin
        stage_valid_r <= 1'b1;
        aw_done_r     <= 1'b0;
        w_done_r      <= 1'b0;
        beat_r        <= '0;
      end else if (stage_free) begin
        stage_valid_r <= 1'b0;
      end else begin
        if (aw_fire) begin
          aw_done_r <= 1'b1;
        end
        if (w_last_fire) begin
          w_done_r <= 1'b1;
        end
        if (w_fire) begin
          beat_r <= beat_r + 1'b1;
        end
      end
    end
  end

  // The staged record shifts down one beat per W transfer
  always_ff @(posedge i_clk) begin
    if (take) begin
      stage_r   <= i_rec;
      aw_addr_r <= base | AXI_ADDR_W'(issue_ptr_r);
    end else if (w_fire) begin
      stage_r <= stage_r >> AXI_DATA_W;
    end
  end

  // Responses
  assign b_ignore = i_b_valid && ignore_r != '0;
  assign b_okay   = i_b_valid && ignore_r == '0 && i_b_resp == AXI_RESP_OKAY;
  assign b_error  = i_b_valid && ignore_r == '0 && i_b_resp != AXI_RESP_OKAY;
  assign reenable = i_cfg.enable && !enable_seen_r;

  always_comb begin
    owed_nxt = owed_r + OWED_W'(take) - OWED_W'(i_b_valid);
    wptr_nxt = wptr_r;
    issue_ptr_nxt = take ? (issue_ptr_r + REC_BYTES) & mask : issue_ptr_r;
    ignore_nxt = ignore_r - OWED_W'(b_ignore);
    error_nxt = error_r && !reenable;

    if (b_okay) begin
      wptr_nxt = (wptr_r + REC_BYTES) & mask;
    end

    // An error or a clear abandons every record still owed
    if (b_error) begin
      error_nxt = 1'b1;
      issue_ptr_nxt = wptr_r;
      ignore_nxt = owed_nxt;
    end
    if (i_clear) begin
      wptr_nxt = '0;
      issue_ptr_nxt = '0;
      ignore_nxt = owed_nxt;
    end
  end

  // Room for one more record, registered from the next issue pointer. RPTR
  // and the size are taken a cycle late, which the ring rules allow.
  assign fill_nxt = (issue_ptr_nxt - rptr) & mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
    end else begin
      room_r <= fill_nxt <= mask - REC_BYTES;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_ptr_r   <= '0;
      wptr_r        <= '0;
      owed_r        <= '0;
      ignore_r      <= '0;
      error_r       <= 1'b0;
      resp_r        <= AXI_RESP_OKAY;
      drops_r       <= '0;
      advance_r     <= 1'b0;
      enable_seen_r <= 1'b0;
    end else begin
      issue_ptr_r   <= issue_ptr_nxt;
      wptr_r        <= wptr_nxt;
      owed_r        <= owed_nxt;
      ignore_r      <= ignore_nxt;
      error_r       <= error_nxt;
      advance_r     <= b_okay;
      enable_seen_r <= i_cfg.enable;
      if (b_error) begin
        resp_r <= i_b_resp;
      end
      if (i_rec_valid && drop) begin
        drops_r <= drops_r + 1'b1;
      end
    end
  end

  // Threshold, checked on the pointer just advanced
  assign wfill = (wptr_r - rptr) & mask;
  assign o_evt_thresh = advance_r && i_cfg.thresh != '0 && wfill >= i_cfg.thresh;
  assign o_evt_stop = b_error;

  assign o_status.wptr = wptr_r;
  assign o_status.error = error_r;
  assign o_status.drops = drops_r;
  assign o_full = !room_r;
  assign o_resp = resp_r;

  // Handshake and pointer checks
  // verilog_format: off
  a_aw_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(o_aw_addr))
    else $error("%m: AW withdrawn or changed before it was taken");
  a_w_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_valid && !i_w_ready |=> o_w_valid && $stable(o_w_data) && $stable(o_w_last))
    else $error("%m: W withdrawn or changed before it was taken");
  a_owed_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed_r <= OWED_MAX && ignore_r <= owed_r)
    else $error("%m: outstanding count out of range");
  a_no_stray_response: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> owed_r != '0)
    else $error("%m: write response with no burst owed");
  a_wptr_on_okay: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wptr_r != $past(wptr_r) |-> $past(b_okay) || $past(i_clear))
    else $error("%m: write pointer moved without an OKAY response");
  a_record_aligned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wptr_r & (REC_BYTES - 1'b1)) == '0 && (issue_ptr_r & (REC_BYTES - 1'b1)) == '0)
    else $error("%m: ring pointer not a multiple of the record size");
  // verilog_format: on

endmodule
