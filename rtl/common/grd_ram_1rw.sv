// One-port RAM with one cycle of read latency
//
// Up to FLOP_MAX_BITS the array is built from flops. A larger array is tiled
// in depth and width from the one-port macro with the smallest total footprint,
// and the bits of the last column past WIDTH are written as zero and never read.
module grd_ram_1rw
  import grd_ram_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[2**ADDR_WIDTH];
    logic [WIDTH-1:0] rdata_r;

    // The array has a power-of-two number of entries, so that no address can
    // index past its end. Entries past DEPTH are never written and read as 0,
    // so synthesis removes them.
    always_ff @(posedge i_clk) begin
      if (i_en && i_we && int'(i_addr) < DEPTH) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= int'(i_addr) < DEPTH ? mem_r[i_addr] : '0;
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam int MACRO = pick_1rw(WIDTH, DEPTH);
    localparam int MACRO_DEPTH = RAM_1RW_DEPTH[MACRO];
    localparam int MACRO_WIDTH = RAM_1RW_WIDTH[MACRO];
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = tiles(DEPTH, MACRO_DEPTH);
    localparam int COLS = tiles(WIDTH, MACRO_WIDTH);
    localparam int ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int TILED_WIDTH = COLS * MACRO_WIDTH;
    localparam int ROW_SLOTS = 1 << ROW_WIDTH;

    logic [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] addr;
    logic [                 ROW_WIDTH-1:0] row;
    logic [                 ROW_WIDTH-1:0] read_row_r;
    logic [               TILED_WIDTH-1:0] wdata;
    logic [               TILED_WIDTH-1:0] rdata      [ROW_SLOTS];

    assign addr  = (MACRO_ADDR_WIDTH + ROW_WIDTH)'(i_addr);
    assign row   = addr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign wdata = TILED_WIDTH'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        grd_ram_macro_1rw #(
            .MACRO(MACRO)
        ) u_macro (
            .i_clk  (i_clk),
            .i_en   (i_en && row == ROW_WIDTH'(r)),
            .i_we   (i_we),
            .i_addr (addr[MACRO_ADDR_WIDTH-1:0]),
            .i_wdata(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Rows past the last macro row read as zero, so the select is a full mux
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
      assign rdata[r] = '0;
    end

    // Row of the last read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    assign o_rdata = rdata[read_row_r][WIDTH-1:0];
  end

  // Access checks
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}) && 32'(i_addr) < DEPTH)
  else $error("%m: access with an unknown command or an address past DEPTH");

endmodule
