// Command ring reader on the AXI4 master's read channels
//
// We fetch each 64-byte command as one INCR burst of four beats, with up to
// four bursts in flight, and issue a burst only when a buffer slot is free
// for it, so the read data channel is never held back. A command goes on to
// the command checks once its four beats have arrived with OKAY, and RPTR
// advances when its verdict comes back. An error response, a cleared ENABLE
// or CLEAR stops the fetch, and bursts still in flight are then collected and
// their data thrown away. IDLE tells software that nothing is in flight,
// buffered or awaiting a verdict, and, while the ring runs, that RPTR has
// reached WPTR.
module grd_cmd_reader
  import grd_pkg::*;
#(
    parameter int SLOTS = 4,
    parameter int MAX_OUTSTANDING = 4,
    localparam int SLOT_W = $clog2(SLOTS),
    localparam int COUNT_W = $clog2(SLOTS + 1),
    localparam int OUT_W = $clog2(MAX_OUTSTANDING + 1),
    localparam int BEAT_W = $clog2(CMD_BEATS),
    localparam int OWED_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring settings; for this ring the software pointer is WPTR
    input ring_cfg_t i_cfg,
    input logic      i_clear,

    // Read channels
    output logic                  o_ar_valid,
    input  logic                  i_ar_ready,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    input  logic                  i_r_valid,
    output logic                  o_r_ready,
    input  logic [AXI_DATA_W-1:0] i_r_data,
    input  logic [           1:0] i_r_resp,
    input  logic                  i_r_last,

    // Commands to the checks and their verdicts
    output logic     o_cmd_valid,
    input  logic     i_cmd_ready,
    output cmd_t     o_cmd,
    input  cmd_rsp_t i_cmd_rsp,

    // Status; the hardware pointer is RPTR
    output ring_status_t       o_status,
    output logic         [1:0] o_resp,
    output logic               o_evt_stop,
    output logic               o_idle
);

  localparam int PTR_W = $bits(i_cfg.rptr);
  localparam logic [PTR_W-1:0] CMD_BYTES = PTR_W'(CMD_BEATS * AXI_DATA_W / 8);
  localparam logic [PTR_W-1:0] CMD_OFS_MASK = CMD_BYTES - 1'b1;
  localparam logic [PTR_W-1:0] ALL_ONES = '1;
  localparam logic [4:0] SIZE_LOG2_MIN = 5'd12;
  localparam logic [4:0] SIZE_LOG2_MAX = 5'd24;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(CMD_BEATS - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);
  localparam logic [COUNT_W-1:0] SLOTS_FULL = COUNT_W'(SLOTS);
  localparam logic [OUT_W-1:0] OUT_MAX = OUT_W'(MAX_OUTSTANDING);

  // Ring geometry; sizes outside 12 to 24 act as the nearer limit
  logic [           4:0] size_log2;
  logic [     PTR_W-1:0] mask;
  logic [AXI_ADDR_W-1:0] base;
  logic [     PTR_W-1:0] wptr;

  assign size_log2 = i_cfg.size_log2 < SIZE_LOG2_MIN ? SIZE_LOG2_MIN
      : i_cfg.size_log2 > SIZE_LOG2_MAX ? SIZE_LOG2_MAX : i_cfg.size_log2;
  assign mask = ~(ALL_ONES << size_log2);
  assign base = i_cfg.base & ~AXI_ADDR_W'(mask);
  assign wptr = i_cfg.rptr & mask & ~CMD_OFS_MASK;

  // State
  logic                  enable_seen_r;
  logic                  error_r;
  logic                  error_nxt;
  logic [           1:0] resp_r;
  logic [          31:0] drops_r;
  logic                  ar_valid_r;
  logic                  ar_void_r;
  logic                  ar_void_nxt;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [     PTR_W-1:0] fetch_ptr_r;
  logic [     PTR_W-1:0] fetch_ofs;
  logic [     PTR_W-1:0] fetch_ptr_nxt;
  logic [     PTR_W-1:0] recv_ptr_r;
  logic [     PTR_W-1:0] recv_ptr_nxt;
  logic [     PTR_W-1:0] rptr_r;
  logic [     PTR_W-1:0] rptr_nxt;
  logic [     OUT_W-1:0] out_r;
  logic [     OUT_W-1:0] out_nxt;
  logic [     OUT_W-1:0] discard_r;
  logic [     OUT_W-1:0] discard_nxt;
  logic [    BEAT_W-1:0] beat_r;
  logic [    SLOT_W-1:0] wr_slot_r;
  logic [    SLOT_W-1:0] rd_slot_r;
  logic [   COUNT_W-1:0] count_r;
  logic [   COUNT_W-1:0] count_nxt;
  logic [    OWED_W-1:0] owed_r;
  logic [    OWED_W-1:0] owed_nxt;
  logic [    OWED_W-1:0] ignore_r;
  logic [    OWED_W-1:0] ignore_nxt;

  // Events of the cycle
  logic                  running;
  logic                  reenable;
  logic                  host_stop;
  logic                  stop;
  logic                  room;
  logic                  issue;
  logic                  ar_fire;
  logic                  r_fire;
  logic                  r_keep;
  logic                  r_error;
  logic                  burst_end;
  logic                  push;
  logic                  pop;
  logic                  verdict;
  logic                  verdict_counts;
  logic                  quiet;
  logic                  idle;

  assign reenable       = i_cfg.enable && !enable_seen_r;
  assign host_stop      = enable_seen_r && !i_cfg.enable;
  assign running        = i_cfg.enable && !error_r;

  // Read data, taken at once. Its slot was set aside when the burst was
  // issued.
  assign r_fire         = i_r_valid;
  assign burst_end      = r_fire && beat_r == LAST_BEAT;
  assign r_keep         = r_fire && discard_r == '0;
  assign r_error        = r_keep && i_r_resp != AXI_RESP_OKAY;
  assign push           = burst_end && r_keep && !r_error && !i_clear;
  assign stop           = r_error || host_stop || i_clear;

  // Commands to the checks
  assign pop            = o_cmd_valid && i_cmd_ready;
  assign verdict        = i_cmd_rsp.valid;
  assign verdict_counts = verdict && ignore_r == '0;

  // Nothing in flight, buffered or awaiting a verdict, and nothing left to
  // fetch while the ring runs
  assign quiet          = !ar_valid_r && out_r == '0 && count_r == '0 && owed_r == '0;
  assign idle           = quiet && (!running || rptr_r == wptr);

  // Burst issue, one address at a time, while a slot is free for its data
  assign ar_fire        = ar_valid_r && i_ar_ready;
  assign room           = out_r != OUT_MAX && 32'(count_r) + 32'(out_r - discard_r) < SLOTS;
  assign fetch_ofs      = fetch_ptr_r & mask;
  assign issue          = !ar_valid_r && running && !stop && fetch_ofs != wptr && room;

  always_comb begin
    out_nxt       = out_r + OUT_W'(ar_fire) - OUT_W'(burst_end);
    count_nxt     = count_r + COUNT_W'(push) - COUNT_W'(pop);
    owed_nxt      = owed_r + OWED_W'(pop) - OWED_W'(verdict);
    recv_ptr_nxt  = push ? (recv_ptr_r + CMD_BYTES) & mask : recv_ptr_r;
    fetch_ptr_nxt = issue ? (fetch_ofs + CMD_BYTES) & mask : fetch_ptr_r;
    rptr_nxt      = verdict_counts ? (rptr_r + CMD_BYTES) & mask : rptr_r;
    ignore_nxt    = ignore_r - OWED_W'(verdict && !verdict_counts);
    error_nxt     = (error_r && !reenable) || r_error;
    discard_nxt   = discard_r - OUT_W'(burst_end && !r_keep) + OUT_W'(ar_fire && ar_void_r);
    ar_void_nxt   = ar_void_r && !ar_fire;

    // A stop throws away every burst in flight, and one whose address is
    // still waiting once it is taken. Fetching resumes after the last command
    // received whole.
    if (stop) begin
      discard_nxt   = out_nxt;
      ar_void_nxt   = ar_valid_r && !ar_fire;
      fetch_ptr_nxt = recv_ptr_nxt;
    end

    // CLEAR also empties the buffer and ignores the verdicts still owed
    if (i_clear) begin
      count_nxt     = '0;
      recv_ptr_nxt  = '0;
      fetch_ptr_nxt = '0;
      rptr_nxt      = '0;
      ignore_nxt    = owed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_seen_r <= 1'b0;
      error_r       <= 1'b0;
      resp_r        <= AXI_RESP_OKAY;
      drops_r       <= '0;
      ar_valid_r    <= 1'b0;
      ar_void_r     <= 1'b0;
      fetch_ptr_r   <= '0;
      recv_ptr_r    <= '0;
      rptr_r        <= '0;
      out_r         <= '0;
      discard_r     <= '0;
      beat_r        <= '0;
      wr_slot_r     <= '0;
      rd_slot_r     <= '0;
      count_r       <= '0;
      owed_r        <= '0;
      ignore_r      <= '0;
    end else begin
      enable_seen_r <= i_cfg.enable;
      error_r       <= error_nxt;
      ar_void_r     <= ar_void_nxt;
      fetch_ptr_r   <= fetch_ptr_nxt;
      recv_ptr_r    <= recv_ptr_nxt;
      rptr_r        <= rptr_nxt;
      out_r         <= out_nxt;
      discard_r     <= discard_nxt;
      count_r       <= count_nxt;
      owed_r        <= owed_nxt;
      ignore_r      <= ignore_nxt;
      if (r_error) begin
        resp_r <= i_r_resp;
      end
      if (verdict && i_cmd_rsp.reject != REJ_NONE) begin
        drops_r <= drops_r + 1'b1;
      end
      if (issue) begin
        ar_valid_r <= 1'b1;
      end else if (ar_fire) begin
        ar_valid_r <= 1'b0;
      end
      if (r_fire) begin
        beat_r <= burst_end ? '0 : beat_r + 1'b1;
      end
      if (i_clear) begin
        wr_slot_r <= '0;
        rd_slot_r <= '0;
      end else begin
        if (push) begin
          wr_slot_r <= wr_slot_r == LAST_SLOT ? '0 : wr_slot_r + 1'b1;
        end
        if (pop) begin
          rd_slot_r <= rd_slot_r == LAST_SLOT ? '0 : rd_slot_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      ar_addr_r <= base | AXI_ADDR_W'(fetch_ofs);
    end
  end

  // Command slots. Each beat is unpacked into its fields as it arrives, in
  // the slot at the write pointer; a command that does not arrive whole is
  // overwritten by the next one.
  cmd_t slot_r[SLOTS];

  always_ff @(posedge i_clk) begin
    if (r_keep) begin
      case (beat_r)
        BEAT_W'(0): begin
          slot_r[wr_slot_r].op           <= cmd_op_e'(i_r_data[3:0]);
          slot_r[wr_slot_r].ch           <= i_r_data[14:8];
          slot_r[wr_slot_r].carr_step_en <= i_r_data[16];
          slot_r[wr_slot_r].code_step_en <= i_r_data[17];
          slot_r[wr_slot_r].sc_step_en   <= i_r_data[18];
          slot_r[wr_slot_r].sc_rate_en   <= i_r_data[19];
          slot_r[wr_slot_r].target       <= i_r_data[127:64];
        end
        BEAT_W'(1): begin
          slot_r[wr_slot_r].carr_rate <= i_r_data[PHASE_W-1:0];
          slot_r[wr_slot_r].code_rate <= i_r_data[64+:PHASE_W];
        end
        BEAT_W'(2): begin
          slot_r[wr_slot_r].sc_rate    <= i_r_data[PHASE_W-1:0];
          slot_r[wr_slot_r].carr_phase <= i_r_data[64+:PHASE_W];
        end
        default: begin
          slot_r[wr_slot_r].code_phase <= i_r_data[63:0];
          slot_r[wr_slot_r].sc_phase   <= i_r_data[127:64];
        end
      endcase
    end
  end

  always_comb begin
    o_cmd = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (rd_slot_r == SLOT_W'(s)) begin
        o_cmd = slot_r[s];
      end
    end
  end

  // Outputs
  assign o_cmd_valid    = i_rst_n && count_r != '0;
  assign o_ar_valid     = i_rst_n && ar_valid_r;
  assign o_ar_addr      = ar_addr_r;
  assign o_r_ready      = 1'b1;
  assign o_status.wptr  = rptr_r;
  assign o_status.error = error_r;
  assign o_status.drops = drops_r;
  assign o_resp         = resp_r;
  assign o_evt_stop     = r_error;
  assign o_idle         = idle;

  // The command ring has no fill threshold
  logic unused_thresh;
  assign unused_thresh = ^i_cfg.thresh;

  // Handshakes, occupancy and pointers
  // verilog_format: off
  a_ar_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(o_ar_addr))
    else $error("%m: AR withdrawn or changed before it was taken");
  a_ar_in_ring: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> (PTR_W'(o_ar_addr) & CMD_OFS_MASK) == '0
        && (PTR_W'(o_ar_addr) & mask) + CMD_BYTES - 1'b1 <= mask)
    else $error("%m: burst not aligned to a command or past the ring end");
  a_issue_with_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> 32'(count_r) + 32'(out_r - discard_r) < SLOTS && out_r < OUT_MAX)
    else $error("%m: burst issued without a free slot for its data");
  a_slots_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(out_r - discard_r) <= SLOTS)
    else $error("%m: more commands in flight and buffered than slots");
  a_push_room: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> count_r != SLOTS_FULL)
    else $error("%m: command received into a full buffer");
  a_out_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_r <= OUT_MAX && discard_r <= out_r)
    else $error("%m: outstanding burst count out of range");
  a_beat_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> out_r != '0)
    else $error("%m: read data with no burst outstanding");
  a_last_beat: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> i_r_last == (beat_r == LAST_BEAT))
    else $error("%m: RLAST not on the fourth beat of a burst");
  a_verdict_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_rsp.valid |-> owed_r != '0)
    else $error("%m: verdict with no command handed to the checks");
  a_ignore_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ignore_r <= owed_r && owed_r <= OWED_W'(SLOTS))
    else $error("%m: verdict count out of range");
  a_cmd_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_ready && !i_clear |=> o_cmd_valid && $stable(o_cmd))
    else $error("%m: command withdrawn or changed before it was taken");
  a_rptr_step: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rptr_r != $past(rptr_r) |-> $past(i_clear)
        || rptr_r == (($past(rptr_r) + CMD_BYTES) & $past(mask)))
    else $error("%m: RPTR moved other than by one command in the ring");
  a_rptr_on_verdict: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rptr_r != $past(rptr_r) |-> $past(i_clear) || $past(i_cmd_rsp.valid))
    else $error("%m: RPTR moved without a verdict");
  a_no_issue_stopped: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> i_cfg.enable && !error_r)
    else $error("%m: burst issued while the ring is stopped");
  a_idle_quiet: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle && !i_cfg.enable |=> !o_ar_valid && !i_r_valid && !o_cmd_valid && !i_cmd_rsp.valid)
    else $error("%m: reader active right after it reported IDLE with the ring disabled");
  a_idle_rptr: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle && !i_clear |=> $stable(rptr_r))
    else $error("%m: RPTR moved right after IDLE");
  // verilog_format: on

endmodule
