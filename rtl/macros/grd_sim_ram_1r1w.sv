// Behavioural core of the register-file macro models
module grd_sim_ram_1r1w #(
    parameter int WORDS = 64,
    parameter int BITS = 8,
    localparam int ADDR_BITS = $clog2(WORDS)
) (
    input  logic                 i_rclk,
    input  logic                 i_wclk,
    input  logic                 i_re,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_raddr,
    input  logic [ADDR_BITS-1:0] i_waddr,
    input  logic [     BITS-1:0] i_wdata,
    input  logic [     BITS-1:0] i_wmask,
    output logic [     BITS-1:0] o_rdata
);

  logic [BITS-1:0] mem_r[WORDS];
  logic [BITS-1:0] rdata_r;

  // Read before write, so a read and a write of one word at one edge return the old word
  always_ff @(posedge i_rclk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  always_ff @(posedge i_wclk) begin
    if (i_we) begin
      mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  assign o_rdata = rdata_r;

  // Pin checks
  a_raddr_known :
  assert property (@(posedge i_rclk) i_re |-> !$isunknown(i_raddr) && 32'(i_raddr) < WORDS)
  else $error("%m: raddr_in unknown or past the last word");
  a_waddr_known :
  assert property (@(posedge i_wclk) i_we |-> !$isunknown(i_waddr) && 32'(i_waddr) < WORDS)
  else $error("%m: waddr_in unknown or past the last word");
  a_wmask_known :
  assert property (@(posedge i_wclk) i_we |-> !$isunknown(i_wmask))
  else $error("%m: wmask_in unknown on a write");

endmodule
