// Behavioural core of the one-port macro models
module grd_sim_ram_1rw #(
    parameter int WORDS = 64,
    parameter int BITS = 8,
    localparam int ADDR_BITS = $clog2(WORDS)
) (
    input  logic                 i_clk,
    input  logic                 i_ce,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_addr,
    input  logic [     BITS-1:0] i_wdata,
    output logic [     BITS-1:0] o_rdata
);

  logic [BITS-1:0] mem_r[WORDS];
  logic [BITS-1:0] rdata_r;

  // The output register changes only on a read, so it keeps the last read word through writes
  always_ff @(posedge i_clk) begin
    if (i_ce) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

  // Pin checks
  a_access_known :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}))
  else $error("%m: we_in or addr_in unknown on an access");
  a_addr_range :
  assert property (@(posedge i_clk) i_ce |-> 32'(i_addr) < WORDS)
  else $error("%m: addr_in past the last word");

endmodule
