// RAM with one read and one write port and one cycle of read latency
//
// Up to FLOP_MAX_BITS the array is built from flops. A larger array is tiled
// in depth and width from the register-file macro with the smallest total
// footprint, with the unused bits of the last column masked off. A read and a
// write of one address in one cycle return the old word.
module grd_ram_1r1w
  import grd_ram_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    localparam int ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_re,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata
);

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[2**ADDR_WIDTH];
    logic [WIDTH-1:0] rdata_r;

    // The array has a power-of-two number of entries, so that no address can
    // index past its end. Entries past DEPTH are never written and read as 0,
    // so synthesis removes them.
    always_ff @(posedge i_clk) begin
      if (i_we && int'(i_waddr) < DEPTH) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= int'(i_raddr) < DEPTH ? mem_r[i_raddr] : '0;
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam int MACRO = pick_1r1w(WIDTH, DEPTH);
    localparam int MACRO_DEPTH = RAM_1R1W_DEPTH[MACRO];
    localparam int MACRO_WIDTH = RAM_1R1W_WIDTH[MACRO];
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = tiles(DEPTH, MACRO_DEPTH);
    localparam int COLS = tiles(WIDTH, MACRO_WIDTH);
    localparam int ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int TILED_WIDTH = COLS * MACRO_WIDTH;
    localparam int ROW_SLOTS = 1 << ROW_WIDTH;

    logic [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] raddr;
    logic [MACRO_ADDR_WIDTH+ROW_WIDTH-1:0] waddr;
    logic [                 ROW_WIDTH-1:0] read_row;
    logic [                 ROW_WIDTH-1:0] write_row;
    logic [                 ROW_WIDTH-1:0] read_row_r;
    logic [               TILED_WIDTH-1:0] wdata;
    logic [               TILED_WIDTH-1:0] wmask;
    logic [               TILED_WIDTH-1:0] rdata      [ROW_SLOTS];

    assign raddr     = (MACRO_ADDR_WIDTH + ROW_WIDTH)'(i_raddr);
    assign waddr     = (MACRO_ADDR_WIDTH + ROW_WIDTH)'(i_waddr);
    assign read_row  = raddr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign write_row = waddr[MACRO_ADDR_WIDTH+:ROW_WIDTH];
    assign wdata     = TILED_WIDTH'(i_wdata);
    assign wmask     = TILED_WIDTH'({WIDTH{1'b1}});

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        grd_ram_macro_1r1w #(
            .MACRO(MACRO)
        ) u_macro (
            .i_clk  (i_clk),
            .i_re   (i_re && read_row == ROW_WIDTH'(r)),
            .i_raddr(raddr[MACRO_ADDR_WIDTH-1:0]),
            .o_rdata(rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_we   (i_we && write_row == ROW_WIDTH'(r)),
            .i_waddr(waddr[MACRO_ADDR_WIDTH-1:0]),
            .i_wdata(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .i_wmask(wmask[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Rows past the last macro row read as zero, so the select is a full mux
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
      assign rdata[r] = '0;
    end

    // Row of the last read
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = rdata[read_row_r][WIDTH-1:0];
  end

  // Access checks
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr) && 32'(i_raddr) < DEPTH)
  else $error("%m: read address unknown or past DEPTH");
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr) && 32'(i_waddr) < DEPTH)
  else $error("%m: write address unknown or past DEPTH");

endmodule
