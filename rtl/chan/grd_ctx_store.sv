// Context bank of one engine: channel contexts and returned loop updates
//
// Each engine keeps the contexts of its own channels and the loop update that
// waits for each channel's next pass, in two one-port RAMs. Writes come from
// pass ends and the loop engine, have no back-pressure and always win the port.
// The scheduler's reads wait for a free cycle, and their data stays on the
// output until the scheduler reads again.
module grd_ctx_store
  import grd_pkg::*;
#(
    parameter  int CHANNELS = CH_PER_ENGINE,
    localparam int LOCAL_W  = $clog2(CHANNELS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Contexts
    input  logic                    i_ctx_rd_req,
    input  logic      [LOCAL_W-1:0] i_ctx_rd_ch,
    output logic                    o_ctx_rd_gnt,
    output chan_ctx_t               o_ctx_rdata,
    input  logic                    i_ctx_wr,
    input  logic      [LOCAL_W-1:0] i_ctx_wr_ch,
    input  chan_ctx_t               i_ctx_wdata,

    // Loop updates
    input  logic                    i_upd_wr,
    input  logic      [LOCAL_W-1:0] i_upd_wr_ch,
    input  loop_upd_t               i_upd_wdata,
    input  logic                    i_upd_rd_req,
    input  logic      [LOCAL_W-1:0] i_upd_rd_ch,
    output logic                    o_upd_rd_gnt,
    output loop_upd_t               o_upd_rdata
);

  localparam int CTX_W = $bits(chan_ctx_t);
  localparam int UPD_W = $bits(loop_upd_t);

  logic [LOCAL_W-1:0] ctx_addr;
  logic [LOCAL_W-1:0] upd_addr;
  logic [  CTX_W-1:0] ctx_rdata;
  logic [  UPD_W-1:0] upd_rdata;

  // Port selection. The enables are held off in reset, where the first edge
  // still sees controls from before the reset.
  assign o_ctx_rd_gnt = i_ctx_rd_req && !i_ctx_wr;
  assign ctx_addr     = i_ctx_wr ? i_ctx_wr_ch : i_ctx_rd_ch;
  assign o_upd_rd_gnt = i_upd_rd_req && !i_upd_wr;
  assign upd_addr     = i_upd_wr ? i_upd_wr_ch : i_upd_rd_ch;

  grd_ram_1rw #(
      .WIDTH(CTX_W),
      .DEPTH(CHANNELS)
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (i_ctx_wr || i_ctx_rd_req)),
      .i_we   (i_ctx_wr),
      .i_addr (ctx_addr),
      .i_wdata(i_ctx_wdata),
      .o_rdata(ctx_rdata)
  );

  grd_ram_1rw #(
      .WIDTH(UPD_W),
      .DEPTH(CHANNELS)
  ) u_upd_ram (
      .i_clk  (i_clk),
      .i_en   (i_rst_n && (i_upd_wr || i_upd_rd_req)),
      .i_we   (i_upd_wr),
      .i_addr (upd_addr),
      .i_wdata(i_upd_wdata),
      .o_rdata(upd_rdata)
  );

  assign o_ctx_rdata = chan_ctx_t'(ctx_rdata);
  assign o_upd_rdata = loop_upd_t'(upd_rdata);

  // Address and grant checks
  // verilog_format: off
  a_ctx_wr_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_wr |-> 32'(i_ctx_wr_ch) < CHANNELS)
    else $error("%m: context write past the bank");
  a_upd_wr_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_upd_wr |-> 32'(i_upd_wr_ch) < CHANNELS)
    else $error("%m: update write past the bank");
  a_ctx_gnt: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctx_rd_gnt |-> !i_ctx_wr)
    else $error("%m: context read granted beside a write");
  // verilog_format: on

endmodule
