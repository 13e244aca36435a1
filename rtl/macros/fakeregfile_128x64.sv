// Simulation model of the fakeregfile_128x64 macro
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  grd_sim_ram_1r1w #(
      .WORDS(128),
      .BITS (64)
  ) u_core (
      .i_rclk (rclk),
      .i_wclk (wclk),
      .i_re   (ren_in),
      .i_we   (wen_in),
      .i_raddr(raddr_in),
      .i_waddr(waddr_in),
      .i_wdata(wdata_in),
      .i_wmask(wmask_in),
      .o_rdata(rdata_out)
  );

endmodule
