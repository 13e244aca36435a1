// Loop fields of the last two dumps of every channel, for the snapshots
//
// We keep loop word 0 and rho of each channel's two latest dump records, with
// the block in which each dump closed, in two RAM banks that the channel's
// records fill in turn. A lookup for tic block b_K returns the newer entry
// that closed before b_K. A START clears the channel, and from then on only a
// record with FIRST opens the new run, so a late record of the old run is
// never taken for it. Each bank is split by channel into groups small enough
// to stay in flops, and the group's registered word is selected after the
// read.
module grd_meas_loop
  import grd_pkg::*;
#(
    parameter  int NUM_CHANNELS = 24,
    localparam int ADDR_W       = $clog2(NUM_CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Dump records as the dump ring's writer takes them
    input logic      i_rec_valid,
    input dump_rec_t i_rec,

    // Runs started, one bit per channel
    input logic [NUM_CHANNELS-1:0] i_start,

    // Lookup for a snapshot in tic block b_K, answered two cycles later
    input  logic                 i_look_valid,
    input  logic [     CH_W-1:0] i_look_ch,
    input  logic [BLK_IDX_W-1:0] i_look_block,
    output logic                 o_look_valid,
    output logic                 o_found,
    output logic [         15:0] o_word0,
    output logic [         63:0] o_rho
);

  // Blocks are kept modulo 2^32 and compared as a signed distance, which
  // holds for any two dumps of one run less than 2^31 blocks apart
  localparam int ENTRY_BLK_W = 32;
  localparam int ENTRY_W = ENTRY_BLK_W + 16 + 64;

  // Channel groups of a bank. A whole bank of the large build would be RAM
  // macros, and the router could not reach their pins cleanly beside the
  // supply straps, so we keep every group at or under the RAM wrapper's flop
  // limit (32 channels of 112 bits).
  localparam int GROUP_ADDR_W = $clog2(grd_ram_pkg::FLOP_MAX_BITS / ENTRY_W + 1) - 1;
  localparam int GROUP_CHANNELS = 1 << GROUP_ADDR_W;
  localparam int GROUPS = (NUM_CHANNELS + GROUP_CHANNELS - 1) / GROUP_CHANNELS;
  localparam int GROUP_W = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam int LOCAL_W = ADDR_W < GROUP_ADDR_W ? ADDR_W : GROUP_ADDR_W;

  typedef struct packed {
    logic [ENTRY_BLK_W-1:0] block;
    logic [15:0]            word0;
    logic [63:0]            rho;
  } entry_t;

  // Per-channel state
  logic   [NUM_CHANNELS-1:0][1:0] filled_r;
  logic   [NUM_CHANNELS-1:0]      newest_r;
  logic   [NUM_CHANNELS-1:0]      wait_first_r;

  // Record intake
  logic   [      ADDR_W-1:0]      rec_addr;
  logic                           rec_first;
  logic                           rec_take;
  logic                           rec_bank;
  entry_t                         rec_entry;

  // Lookup
  logic   [      ADDR_W-1:0]      look_addr;
  logic   [     GROUP_W-1:0]      rec_group;
  logic   [     LOCAL_W-1:0]      rec_local;
  logic   [     GROUP_W-1:0]      look_group;
  logic   [     LOCAL_W-1:0]      look_local;
  logic   [     GROUP_W-1:0]      look_group_r;
  logic                           rec_wait;
  logic                           rec_start;
  logic                           rec_newest;
  logic   [             1:0]      look_filled;
  logic                           look_newest;
  logic                           look_r;
  logic   [ ENTRY_BLK_W-1:0]      look_block_r;
  logic   [             1:0]      look_filled_r;
  logic                           look_newest_r;
  entry_t [             1:0]      look_entry;
  entry_t                         group_entry   [2][GROUPS];
  logic   [             1:0]      older;
  logic                           pick;

  assign rec_addr  = ADDR_W'(i_rec.dump.ch);
  assign rec_first = i_rec.dump.flags[DFLAG_FIRST];
  assign rec_take  = i_rec_valid && (rec_first || !rec_wait) && !rec_start;
  assign rec_bank  = !rec_newest;

  // Per-channel state of the record's channel and of the looked-up one. The
  // selects are an OR over decoded terms, which synthesis builds as a tree; an
  // if-chain over the channels became a priority chain too long for a cycle.
  always_comb begin
    rec_wait    = 1'b0;
    rec_start   = 1'b0;
    rec_newest  = 1'b0;
    look_filled = '0;
    look_newest = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rec_wait    |= wait_first_r[c] && rec_addr == ADDR_W'(c);
      rec_start   |= i_start[c] && rec_addr == ADDR_W'(c);
      rec_newest  |= newest_r[c] && rec_addr == ADDR_W'(c);
      look_filled |= filled_r[c] & {2{look_addr == ADDR_W'(c)}};
      look_newest |= newest_r[c] && look_addr == ADDR_W'(c);
    end
  end

  always_comb begin
    rec_entry       = '0;
    rec_entry.block = i_rec.dump.index[8+:ENTRY_BLK_W];
    rec_entry.word0 = i_rec.dump.loop_word0[15:0];
    rec_entry.rho   = i_rec.loop.range;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r     <= '0;
      newest_r     <= '0;
      wait_first_r <= '0;
    end else begin
      if (rec_take) begin
        newest_r[rec_addr]           <= rec_bank;
        filled_r[rec_addr][rec_bank] <= 1'b1;
        wait_first_r[rec_addr]       <= 1'b0;
        if (rec_first) begin
          filled_r[rec_addr][!rec_bank] <= 1'b0;
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_start[c]) begin
          filled_r[c]     <= 2'b00;
          wait_first_r[c] <= 1'b1;
        end
      end
    end
  end

  // Entry banks; a lookup in the cycle of a write sees the state before it
  assign look_addr  = ADDR_W'(i_look_ch);
  assign rec_group  = GROUP_W'(32'(rec_addr) >> GROUP_ADDR_W);
  assign rec_local  = LOCAL_W'(rec_addr);
  assign look_group = GROUP_W'(32'(look_addr) >> GROUP_ADDR_W);
  assign look_local = LOCAL_W'(look_addr);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int REST = NUM_CHANNELS - g * GROUP_CHANNELS;
      localparam int DEPTH = REST < GROUP_CHANNELS ? REST : GROUP_CHANNELS;
      localparam int DEPTH_W = DEPTH > 1 ? $clog2(DEPTH) : 1;

      grd_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(DEPTH)
      ) u_entries (
          .i_clk  (i_clk),
          .i_re   (i_look_valid && look_group == GROUP_W'(g)),
          .i_raddr(DEPTH_W'(look_local)),
          .o_rdata(group_entry[b][g]),
          .i_we   (rec_take && rec_bank == 1'(b) && rec_group == GROUP_W'(g)),
          .i_waddr(DEPTH_W'(rec_local)),
          .i_wdata(rec_entry)
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_r <= 1'b0;
    end else begin
      look_r <= i_look_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_look_valid) begin
      look_block_r  <= i_look_block[ENTRY_BLK_W-1:0];
      look_filled_r <= look_filled;
      look_newest_r <= look_newest;
      look_group_r  <= look_group;
    end
  end

  // Word of the looked-up group
  always_comb begin
    look_entry = '0;
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < GROUPS; g++) begin
        look_entry[b] |= group_entry[b][g] & {ENTRY_W{look_group_r == GROUP_W'(g)}};
      end
    end
  end

  // Newer entry that closed before the tic block
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [ENTRY_BLK_W-1:0] distance;
      distance = look_block_r - look_entry[b].block;
      older[b] = look_filled_r[b] && distance != '0 && !distance[ENTRY_BLK_W-1];
    end
    pick = older[look_newest_r] ? look_newest_r : !look_newest_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_look_valid <= 1'b0;
    end else begin
      o_look_valid <= look_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_r) begin
      o_found <= older[pick];
      o_word0 <= older[pick] ? look_entry[pick].word0 : '0;
      o_rho   <= older[pick] ? look_entry[pick].rho : '0;
    end
  end

  // Only the low block bits are kept
  logic unused_block;
  assign unused_block = ^i_look_block[BLK_IDX_W-1:ENTRY_BLK_W];

  // Table checks
  // verilog_format: off
  a_rec_channel: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_valid |-> int'(i_rec.dump.ch) < NUM_CHANNELS)
    else $error("%m: record of a channel past NUM_CHANNELS");
  a_look_channel: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_look_valid |-> int'(i_look_ch) < NUM_CHANNELS)
    else $error("%m: lookup of a channel past NUM_CHANNELS");
  a_newest_filled: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_look_valid && look_filled != 2'b00 |-> look_filled[look_newest])
    else $error("%m: newest entry of a channel not filled");
  // verilog_format: on

endmodule
