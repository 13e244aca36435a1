// Dual-clock first-word-fall-through FIFO with independent resets
//
// Entries sit in a flop array written on the write clock and read on the read
// clock, and gray-coded pointers cross between the sides. Each side has its own
// reset, which it passes to the other side by a request and acknowledge. A side
// holds its pointer at zero and takes no transfer from its own reset or the
// peer's request until the exchange is over and the pointers have settled, so
// the FIFO comes back empty (flushed).
module grd_async_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH_LOG2 = 4
) (
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_peer_down,
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [WIDTH-1:0] o_rd_data,
    output logic             o_rd_peer_down
);

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int PTR_WIDTH = DEPTH_LOG2 + 1;
  localparam int LINK_STAGES = 2;

  // A reset moves its own pointer to zero in one step, which is no gray step.
  // The pointers cross with one stage more than the reset request, so the peer
  // is down no later than the cycle in which the jump reaches it.
  localparam int PTR_STAGES = LINK_STAGES + 1;
  localparam int SETTLE = PTR_STAGES + 1;

  // Gray codes of two pointers DEPTH apart differ in their top two bits only
  localparam logic [PTR_WIDTH-1:0] FULL_XOR = {2'b11, {(PTR_WIDTH - 2) {1'b0}}};

  function automatic logic [PTR_WIDTH-1:0] to_gray(logic [PTR_WIDTH-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_WIDTH-1:0] from_gray(logic [PTR_WIDTH-1:0] gray);
    logic [PTR_WIDTH-1:0] bin;
    bin[PTR_WIDTH-1] = gray[PTR_WIDTH-1];
    for (int i = PTR_WIDTH - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic [    WIDTH-1:0] mem_r        [DEPTH];

  logic                 wr_request;
  logic                 wr_ack;
  logic                 wr_up;
  logic [PTR_WIDTH-1:0] wr_bin_r;
  logic [PTR_WIDTH-1:0] wr_bin_nxt;
  logic [PTR_WIDTH-1:0] wr_gray_r;
  logic [PTR_WIDTH-1:0] rd_gray_sync;
  logic                 wr_full;
  logic                 wr_push;

  logic                 rd_request;
  logic                 rd_ack;
  logic                 rd_up;
  logic [PTR_WIDTH-1:0] rd_bin_r;
  logic [PTR_WIDTH-1:0] rd_bin_nxt;
  logic [PTR_WIDTH-1:0] rd_gray_r;
  logic [PTR_WIDTH-1:0] wr_gray_sync;
  logic                 rd_empty;
  logic                 rd_pop;

  // Write side
  grd_async_fifo_link #(
      .STAGES(LINK_STAGES),
      .SETTLE(SETTLE)
  ) u_wr_link (
      .i_clk         (i_wr_clk),
      .i_rst_n       (i_wr_rst_n),
      .i_peer_request(rd_request),
      .i_peer_ack    (rd_ack),
      .o_request     (wr_request),
      .o_ack         (wr_ack),
      .o_up          (wr_up)
  );

  grd_sync #(
      .WIDTH (PTR_WIDTH),
      .STAGES(PTR_STAGES)
  ) u_rd_ptr_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_gray_r),
      .o_q    (rd_gray_sync)
  );

  assign wr_full        = (wr_gray_r ^ rd_gray_sync) == FULL_XOR;
  assign o_wr_ready     = i_wr_rst_n && wr_up && !wr_full;
  assign o_wr_peer_down = !wr_up;
  assign wr_push        = i_wr_valid && o_wr_ready;
  assign wr_bin_nxt     = wr_up ? wr_bin_r + PTR_WIDTH'(wr_push) : '0;

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else begin
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= to_gray(wr_bin_nxt);
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      mem_r[wr_bin_r[DEPTH_LOG2-1:0]] <= i_wr_data;
    end
  end

  // Read side
  grd_async_fifo_link #(
      .STAGES(LINK_STAGES),
      .SETTLE(SETTLE)
  ) u_rd_link (
      .i_clk         (i_rd_clk),
      .i_rst_n       (i_rd_rst_n),
      .i_peer_request(wr_request),
      .i_peer_ack    (wr_ack),
      .o_request     (rd_request),
      .o_ack         (rd_ack),
      .o_up          (rd_up)
  );

  grd_sync #(
      .WIDTH (PTR_WIDTH),
      .STAGES(PTR_STAGES)
  ) u_wr_ptr_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_gray_r),
      .o_q    (wr_gray_sync)
  );

  assign rd_empty       = rd_gray_r == wr_gray_sync;
  assign o_rd_valid     = i_rd_rst_n && rd_up && !rd_empty;
  assign o_rd_data      = mem_r[rd_bin_r[DEPTH_LOG2-1:0]];
  assign o_rd_peer_down = !rd_up;
  assign rd_pop         = o_rd_valid && i_rd_ready;
  assign rd_bin_nxt     = rd_up ? rd_bin_r + PTR_WIDTH'(rd_pop) : '0;

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= to_gray(rd_bin_nxt);
    end
  end

  // Parameter and storage checks
  if (DEPTH_LOG2 < 1) begin : g_bad_depth
    $error("grd_async_fifo: DEPTH_LOG2 must be at least 1");
  end
  if (WIDTH * DEPTH > grd_ram_pkg::FLOP_MAX_BITS) begin : g_too_large
    $error("grd_async_fifo: WIDTH x DEPTH over FLOP_MAX_BITS");
  end

  // Pointer checks, write side
  // verilog_format: off
  a_wr_gray_step: assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
      $past(i_wr_rst_n) && $past(wr_up) |-> $onehot0(wr_gray_r ^ $past(wr_gray_r)))
    else $error("%m: write pointer moved by more than one gray step");
  a_wr_occupancy: assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
      wr_up |-> wr_bin_r - from_gray(rd_gray_sync) <= PTR_WIDTH'(DEPTH))
    else $error("%m: write pointer more than DEPTH ahead of the read pointer");

  // Pointer and handshake checks, read side
  a_rd_gray_step: assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      $past(i_rd_rst_n) && $past(rd_up) |-> $onehot0(rd_gray_r ^ $past(rd_gray_r)))
    else $error("%m: read pointer moved by more than one gray step");
  a_rd_occupancy: assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      rd_up |-> from_gray(wr_gray_sync) - rd_bin_r <= PTR_WIDTH'(DEPTH))
    else $error("%m: read pointer passed the write pointer");
  a_rd_valid_held: assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      o_rd_valid && !i_rd_ready |=> !rd_up || (o_rd_valid && $stable(o_rd_data)))
    else $error("%m: head entry dropped or changed before it was read");
  // verilog_format: on

endmodule
