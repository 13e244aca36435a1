// Synchronous first-word-fall-through FIFO
//
// Up to FLOP_MAX_BITS the entries sit in a flop array and the head entry is
// shown straight from it. A larger FIFO keeps its entries in grd_ram_1r1w and
// prefetches up to two of them into output registers, so it still moves one
// entry per cycle, and a write reaches the output two cycles later. A write is
// refused while the FIFO is full, even in a cycle that also reads, and
// neither side takes a transfer during reset.
module grd_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int PTR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic [      WIDTH-1:0] i_data,
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [      WIDTH-1:0] o_data,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam logic [PTR_WIDTH-1:0] LAST = PTR_WIDTH'(DEPTH - 1);

  logic [  PTR_WIDTH-1:0] wr_ptr_r;
  logic [  PTR_WIDTH-1:0] rd_ptr_r;
  logic [COUNT_WIDTH-1:0] count_r;
  logic                   push;
  logic                   pop;
  logic                   advance;

  assign o_ready = i_rst_n && count_r != COUNT_WIDTH'(DEPTH);
  assign o_count = count_r;
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  // Write pointer, read pointer and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r == LAST ? '0 : wr_ptr_r + 1'b1;
      end
      if (advance) begin
        rd_ptr_r <= rd_ptr_r == LAST ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  if (WIDTH * DEPTH <= grd_ram_pkg::FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    assign o_valid = i_rst_n && count_r != '0;
    assign advance = pop;

    // Head entry, as a mux over the DEPTH entries that exist
    always_comb begin
      o_data = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (rd_ptr_r == PTR_WIDTH'(i)) begin
          o_data = mem_r[i];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end

    // verilog_format: off
    a_pointers_agree: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count_r == '0 || count_r == COUNT_WIDTH'(DEPTH)) == (wr_ptr_r == rd_ptr_r))
      else $error("%m: pointers disagree with the count");
    // verilog_format: on

  end else begin : g_ram
    logic [COUNT_WIDTH-1:0] stored_r;
    logic                   fetched_r;
    logic [            1:0] held_r;
    logic [            1:0] queued;
    logic [            1:0] kept;
    logic [      WIDTH-1:0] head_r;
    logic [      WIDTH-1:0] second_r;
    logic [      WIDTH-1:0] ram_data;
    logic [      WIDTH-1:0] first;
    logic [      WIDTH-1:0] second;

    grd_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (advance),
        .i_raddr(rd_ptr_r),
        .o_rdata(ram_data),
        .i_we   (push),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_data)
    );

    // Output queue: the held registers, then the word fetched last cycle
    assign queued  = held_r + 2'(fetched_r);
    assign kept    = queued - 2'(pop);
    assign first   = held_r != '0 ? head_r : ram_data;
    assign second  = held_r == 2'd2 ? second_r : ram_data;
    assign o_valid = i_rst_n && queued != '0;
    assign o_data  = first;

    // Fetch when the word will find a free output register next cycle
    assign advance = i_rst_n && stored_r != '0 && kept < 2'd2;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stored_r  <= '0;
        fetched_r <= 1'b0;
        held_r    <= '0;
      end else begin
        stored_r  <= stored_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(advance);
        fetched_r <= advance;
        held_r    <= kept;
      end
    end

    always_ff @(posedge i_clk) begin
      head_r   <= pop ? second : first;
      second_r <= second;
    end

    // Prefetch checks
    // verilog_format: off
    a_queue_bound: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queued <= 2'd2)
      else $error("%m: more than two words in the output queue");
    a_count_split: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(count_r) == 32'(stored_r) + 32'(queued))
      else $error("%m: count disagrees with the RAM and output occupancy");
    // verilog_format: on
  end

  // Handshake and occupancy checks
  // verilog_format: off
  if ((1 << COUNT_WIDTH) - 1 > DEPTH) begin : g_count_check
    a_count_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r <= COUNT_WIDTH'(DEPTH))
      else $error("%m: count past DEPTH");
  end
  a_valid_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(o_data))
    else $error("%m: head entry dropped or changed before it was read");
  // verilog_format: on

endmodule
