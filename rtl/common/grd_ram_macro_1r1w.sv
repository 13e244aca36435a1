// One register-file macro, chosen by its index in grd_ram_pkg
module grd_ram_macro_1r1w
  import grd_ram_pkg::*;
#(
    parameter int MACRO = 0,
    localparam int DEPTH = RAM_1R1W_DEPTH[MACRO],
    localparam int WIDTH = RAM_1R1W_WIDTH[MACRO],
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_re,
    input  logic [ADDR_WIDTH-1:0] i_raddr,
    output logic [     WIDTH-1:0] o_rdata,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_waddr,
    input  logic [     WIDTH-1:0] i_wdata,
    input  logic [     WIDTH-1:0] i_wmask
);

  case (MACRO)
    0: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .wen_in   (i_we),
          .raddr_in (i_raddr),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (i_wmask),
          .rdata_out(o_rdata)
      );
    end
    1: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .wen_in   (i_we),
          .raddr_in (i_raddr),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (i_wmask),
          .rdata_out(o_rdata)
      );
    end
    2: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re),
          .wen_in   (i_we),
          .raddr_in (i_raddr),
          .waddr_in (i_waddr),
          .wdata_in (i_wdata),
          .wmask_in (i_wmask),
          .rdata_out(o_rdata)
      );
    end
    default:
    begin : g_unknown
      $error("grd_ram_macro_1r1w: no macro with index %0d", MACRO);
    end
  endcase

  // Access checks
  a_read_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr))
  else $error("%m: read with an unknown address");
  a_write_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown({i_waddr, i_wmask}))
  else $error("%m: write with an unknown address or mask");

endmodule
