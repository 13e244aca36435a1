// Sample buffer: per-port circular RAM of 64 words of 16 samples
//
// Samples arrive one per clock from the ingest pipeline and go to their port's
// write side. Engines read in their own slot of four, which gives each port RAM
// at most one read per cycle. A read is stale when its port's write index, or
// the highest block that index has reached, is four or more blocks past the
// block read. Each is a 57-bit compare of block numbers, split over the two
// cycles of read latency.
module grd_sbuf
  import grd_pkg::*;
#(
    parameter int NUM_PORTS   = LARGE_PORTS,
    parameter int NUM_ENGINES = LARGE_ENGINES
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic         [      ENG_W-1:0]                i_slot,
    input  logic                                          i_wr_valid,
    input  logic         [     PORT_W-1:0]                i_wr_port,
    input  smp_t                                          i_wr_smp,
    input  logic                                          i_wr_mark,
    input  logic                                          i_wr_realign,
    input  logic                                          i_wr_up,
    input  logic                                          i_wr_array,
    input  logic         [  SMP_IDX_W-1:0]                i_wr_index,
    input  logic         [  NUM_PORTS-1:0]                i_port_down,
    input  logic         [  NUM_PORTS-1:0]                i_check_en,
    input  logic         [  SMP_IDX_W-1:0]                i_time,
    input  logic         [  SMP_IDX_W-1:0]                i_time_next,
    output logic         [  NUM_PORTS-1:0][SMP_IDX_W-1:0] o_wr_index,
    output logic         [  NUM_PORTS-1:0]                o_port_up,
    output logic         [  NUM_PORTS-1:0]                o_drift,
    output logic                                          o_mark_valid,
    output logic         [     PORT_W-1:0]                o_mark_port,
    output logic         [  SMP_IDX_W-1:0]                o_mark_index,
    input  sbuf_rd_req_t [NUM_ENGINES-1:0]                i_req,
    output sbuf_rd_rsp_t [NUM_ENGINES-1:0]                o_rsp
);

  localparam int BLK_LO_W = BLK_IDX_W / 2;
  localparam int BLK_HI_W = BLK_IDX_W - BLK_LO_W;
  localparam int BLK_SHIFT = SMP_IDX_W - BLK_IDX_W;
  localparam int WORD_BLK_SHIFT = WORD_IDX_W - BLK_IDX_W;

  sbuf_rd_req_t [ TDM_SLOTS-1:0]                 req_pad;
  logic         [ TDM_SLOTS-1:0][ SMP_IDX_W-1:0] index_pad;
  logic         [ TDM_SLOTS-1:0][ SMP_IDX_W-1:0] w_pad;
  logic         [ TDM_SLOTS-1:0][ BLK_IDX_W-1:0] mark_pad;
  logic         [ TDM_SLOTS-1:0][BUF_WORD_W-1:0] rdata_pad;
  logic         [ TDM_SLOTS-1:0]                 ram_re;

  // Read request of the engine that owns this slot
  sbuf_rd_req_t                                  req;
  logic         [ BLK_IDX_W-1:0]                 req_block;
  logic         [ BLK_IDX_W-1:0]                 w_block;
  logic         [ BLK_IDX_W-1:0]                 mark_block;

  logic                                          r1_valid_r;
  logic         [     ENG_W-1:0]                 r1_engine_r;
  logic         [    PORT_W-1:0]                 r1_port_r;
  logic         [ BLK_IDX_W-1:0]                 r1_w_block_r;
  logic         [ BLK_IDX_W-1:0]                 r1_req_block_r;
  logic         [ BLK_IDX_W-1:0]                 r1_mark_block_r;
  logic                                          r1_stale;

  logic                                          r2_valid_r;
  logic         [     ENG_W-1:0]                 r2_engine_r;
  logic                                          r2_stale_r;
  logic         [BUF_WORD_W-1:0]                 r2_data_r;

  logic                                          mark_valid_r;
  logic         [    PORT_W-1:0]                 mark_port_r;
  logic         [ SMP_IDX_W-1:0]                 mark_index_r;

  for (genvar e = 0; e < TDM_SLOTS; e++) begin : g_req
    if (e < NUM_ENGINES) begin : g_present
      assign req_pad[e] = i_req[e];
    end else begin : g_absent
      assign req_pad[e] = '0;
    end
  end

  assign req        = req_pad[i_slot];
  assign req_block  = req.word[WORD_BLK_SHIFT+:BLK_IDX_W];
  assign w_block    = w_pad[req.port][BLK_SHIFT+:BLK_IDX_W];
  assign mark_block = mark_pad[req.port];

  // Per-port write side and RAM
  for (genvar p = 0; p < TDM_SLOTS; p++) begin : g_port
    if (p < NUM_PORTS) begin : g_present
      grd_sbuf_port u_port (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_wr_sel    (i_wr_valid && i_wr_port == PORT_W'(p)),
          .i_wr_realign(i_wr_realign),
          .i_wr_up     (i_wr_up),
          .i_wr_array  (i_wr_array),
          .i_wr_index  (i_wr_index),
          .i_wr_smp    (i_wr_smp),
          .i_time      (i_time),
          .i_time_next (i_time_next),
          .i_port_down (i_port_down[p]),
          .i_check_en  (i_check_en[p]),
          .i_rd_en     (ram_re[p]),
          .i_rd_addr   (req.word[BUF_ADDR_W-1:0]),
          .o_rd_data   (rdata_pad[p]),
          .o_index     (index_pad[p]),
          .o_wr_index  (w_pad[p]),
          .o_up        (o_port_up[p]),
          .o_drift     (o_drift[p]),
          .o_mark_blk  (mark_pad[p])
      );

      assign ram_re[p]     = req.valid && req.port == PORT_W'(p);
      assign o_wr_index[p] = w_pad[p];
    end else begin : g_absent
      assign ram_re[p]    = 1'b0;
      assign index_pad[p] = '0;
      assign w_pad[p]     = '0;
      assign mark_pad[p]  = '0;
      assign rdata_pad[p] = '0;
    end
  end

  // Read stage 1: request and the write index of its port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= req.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_engine_r     <= i_slot;
    r1_port_r       <= req.port;
    r1_w_block_r    <= w_block;
    r1_req_block_r  <= req_block;
    r1_mark_block_r <= mark_block;
  end

  // Read stage 2: stale when the write index or the mark is four or more
  // blocks ahead. The 57-bit difference is formed in two halves, with both
  // borrows tried on the high half, so no carry runs the whole width.
  function automatic logic four_ahead(logic [BLK_IDX_W-1:0] upper, logic [BLK_IDX_W-1:0] lower);
    logic [BLK_LO_W:0] low_diff;
    logic [BLK_HI_W:0] high_diff;
    logic [BLK_HI_W:0] high_diff_borrow;
    logic              high_negative;
    logic              high_zero;
    low_diff = {1'b0, upper[BLK_LO_W-1:0]} - {1'b0, lower[BLK_LO_W-1:0]};
    high_diff = {1'b0, upper[BLK_LO_W+:BLK_HI_W]} - {1'b0, lower[BLK_LO_W+:BLK_HI_W]};
    high_diff_borrow = {1'b0, upper[BLK_LO_W+:BLK_HI_W]} + ~{1'b0, lower[BLK_LO_W+:BLK_HI_W]};
    high_negative = low_diff[BLK_LO_W] ? high_diff_borrow[BLK_HI_W] : high_diff[BLK_HI_W];
    high_zero = low_diff[BLK_LO_W] ? high_diff_borrow == '0 : high_diff == '0;
    return !high_negative && (!high_zero || |low_diff[BLK_LO_W-1:2]);
  endfunction

  assign r1_stale = four_ahead(
      r1_w_block_r, r1_req_block_r
  ) || four_ahead(
      r1_mark_block_r, r1_req_block_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r2_engine_r <= r1_engine_r;
    r2_stale_r  <= r1_stale;
    r2_data_r   <= rdata_pad[r1_port_r];
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_rsp
    assign o_rsp[e].valid = r2_valid_r && r2_engine_r == ENG_W'(e);
    assign o_rsp[e].stale = r2_stale_r;
    assign o_rsp[e].data  = r2_data_r;
  end

  // Time-mark report: index of the marked sample just written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= i_wr_valid && i_wr_mark;
    end
  end

  always_ff @(posedge i_clk) begin
    mark_port_r  <= i_wr_port;
    mark_index_r <= index_pad[i_wr_port];
  end

  assign o_mark_valid = mark_valid_r;
  assign o_mark_port  = mark_port_r;
  assign o_mark_index = mark_index_r;

  // Access checks
  // verilog_format: off
  a_one_read_per_ram: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(ram_re))
    else $error("%m: two reads of one port RAM in a cycle");
  a_read_port_present: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req.valid |-> 32'(req.port) < NUM_PORTS)
    else $error("%m: read of an absent port");
  a_write_port_present: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> 32'(i_wr_port) < NUM_PORTS)
    else $error("%m: write to an absent port");
  a_stale_at_mark: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r1_valid_r && r1_mark_block_r >= r1_req_block_r + BLK_IDX_W'(4) |-> r1_stale)
    else $error("%m: read of a block the port has overwritten not marked stale");
  // verilog_format: on

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_slot_check
    // verilog_format: off
    a_read_in_own_slot: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req[e].valid |-> i_slot == ENG_W'(e))
      else $error("%m: engine %0d read outside its slot", e);
    // verilog_format: on
  end

endmodule
