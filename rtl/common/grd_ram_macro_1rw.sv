// One one-port macro, chosen by its index in grd_ram_pkg
module grd_ram_macro_1rw
  import grd_ram_pkg::*;
#(
    parameter int MACRO = 0,
    localparam int DEPTH = RAM_1RW_DEPTH[MACRO],
    localparam int WIDTH = RAM_1RW_WIDTH[MACRO],
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  case (MACRO)
    0: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    1: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    2: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    3: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    4: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    5: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    6: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    7: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    8: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    9: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    10: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    11: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    12: begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    13: begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    14: begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (i_wdata),
          .rd_out (o_rdata)
      );
    end
    default:
    begin : g_unknown
      $error("grd_ram_macro_1rw: no macro with index %0d", MACRO);
    end
  endcase

  // Access check
  a_access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("%m: access with an unknown command or address");

endmodule
