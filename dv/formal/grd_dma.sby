[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions grd_pkg.sv grd_ring_writer.sv grd_cmd_reader.sv grd_dma.sv --top grd_dma
read_slang grd_pkg.sv grd_dma_props.sv top.sv --top top
prep -top top

[files]
rtl/grd_pkg.sv
rtl/host/grd_ring_writer.sv
rtl/host/grd_cmd_reader.sv
rtl/host/grd_dma.sv
dv/formal/grd_dma_props.sv

[file top.sv]
module top
  import grd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dump_valid,
    input dump_rec_t i_dump,
    input logic i_dump_drop,
    input logic i_meas_valid,
    input logic [MEAS_BEATS-1:0][AXI_DATA_W-1:0] i_meas,
    input logic i_meas_drop,
    input logic i_acq_valid,
    input logic [ ACQ_BEATS-1:0][AXI_DATA_W-1:0] i_acq,
    input ring_cfg_t [3:0] i_ring_cfg,
    input logic [3:0] i_ring_clear,
    input logic i_cmd_ready,
    input cmd_rsp_t i_cmd_rsp,
    input logic i_m_awready,
    input logic i_m_wready,
    input logic i_m_bvalid,
    input logic [ AXI_ID_W-1:0] i_m_bid,
    input logic [ 1:0] i_m_bresp,
    input logic i_m_arready,
    input logic i_m_rvalid,
    input logic [ AXI_ID_W-1:0] i_m_rid,
    input logic [ AXI_DATA_W-1:0] i_m_rdata,
    input logic [ 1:0] i_m_rresp,
    input logic i_m_rlast
);

  logic o_dump_ready;
  logic o_meas_ready;
  logic o_acq_ready;
  ring_status_t [3:0] o_ring_status;
  logic [3:0] o_ring_full;
  logic [3:0][1:0] o_ring_resp;
  logic [2:0] o_evt_thresh;
  logic [3:0] o_ring_stop;
  logic o_cmd_valid;
  cmd_t o_cmd;
  logic o_m_awvalid;
  logic [ AXI_ID_W-1:0] o_m_awid;
  logic [ AXI_ADDR_W-1:0] o_m_awaddr;
  logic [ AXI_LEN_W-1:0] o_m_awlen;
  logic [ 2:0] o_m_awsize;
  logic [ 1:0] o_m_awburst;
  logic [ 3:0] o_m_awcache;
  logic [ 2:0] o_m_awprot;
  logic o_m_wvalid;
  logic [ AXI_DATA_W-1:0] o_m_wdata;
  logic [AXI_DATA_W/8-1:0] o_m_wstrb;
  logic o_m_wlast;
  logic o_m_bready;
  logic o_m_arvalid;
  logic [ AXI_ID_W-1:0] o_m_arid;
  logic [ AXI_ADDR_W-1:0] o_m_araddr;
  logic [ AXI_LEN_W-1:0] o_m_arlen;
  logic [ 2:0] o_m_arsize;
  logic [ 1:0] o_m_arburst;
  logic [ 3:0] o_m_arcache;
  logic [ 2:0] o_m_arprot;
  logic o_m_rready;
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  am_reset_first: assume property (@(posedge i_clk) !first_r || !i_rst_n);

  grd_dma u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_dump_valid(i_dump_valid),
      .o_dump_ready(o_dump_ready),
      .i_dump(i_dump),
      .i_dump_drop(i_dump_drop),
      .i_meas_valid(i_meas_valid),
      .o_meas_ready(o_meas_ready),
      .i_meas(i_meas),
      .i_meas_drop(i_meas_drop),
      .i_acq_valid(i_acq_valid),
      .o_acq_ready(o_acq_ready),
      .i_acq(i_acq),
      .i_ring_cfg(i_ring_cfg),
      .i_ring_clear(i_ring_clear),
      .o_ring_status(o_ring_status),
      .o_ring_full(o_ring_full),
      .o_ring_resp(o_ring_resp),
      .o_evt_thresh(o_evt_thresh),
      .o_ring_stop(o_ring_stop),
      .o_cmd_valid(o_cmd_valid),
      .i_cmd_ready(i_cmd_ready),
      .o_cmd(o_cmd),
      .i_cmd_rsp(i_cmd_rsp),
      .o_m_awvalid(o_m_awvalid),
      .i_m_awready(i_m_awready),
      .o_m_awid(o_m_awid),
      .o_m_awaddr(o_m_awaddr),
      .o_m_awlen(o_m_awlen),
      .o_m_awsize(o_m_awsize),
      .o_m_awburst(o_m_awburst),
      .o_m_awcache(o_m_awcache),
      .o_m_awprot(o_m_awprot),
      .o_m_wvalid(o_m_wvalid),
      .i_m_wready(i_m_wready),
      .o_m_wdata(o_m_wdata),
      .o_m_wstrb(o_m_wstrb),
      .o_m_wlast(o_m_wlast),
      .i_m_bvalid(i_m_bvalid),
      .o_m_bready(o_m_bready),
      .i_m_bid(i_m_bid),
      .i_m_bresp(i_m_bresp),
      .o_m_arvalid(o_m_arvalid),
      .i_m_arready(i_m_arready),
      .o_m_arid(o_m_arid),
      .o_m_araddr(o_m_araddr),
      .o_m_arlen(o_m_arlen),
      .o_m_arsize(o_m_arsize),
      .o_m_arburst(o_m_arburst),
      .o_m_arcache(o_m_arcache),
      .o_m_arprot(o_m_arprot),
      .i_m_rvalid(i_m_rvalid),
      .o_m_rready(o_m_rready),
      .i_m_rid(i_m_rid),
      .i_m_rdata(i_m_rdata),
      .i_m_rresp(i_m_rresp),
      .i_m_rlast(i_m_rlast)
  );

  grd_dma_props u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_dump_valid(i_dump_valid),
      .o_dump_ready(o_dump_ready),
      .i_meas_valid(i_meas_valid),
      .o_meas_ready(o_meas_ready),
      .i_acq_valid(i_acq_valid),
      .o_acq_ready(o_acq_ready),
      .i_ring_cfg(i_ring_cfg),
      .o_ring_full(o_ring_full),
      .o_m_awvalid(o_m_awvalid),
      .i_m_awready(i_m_awready),
      .o_m_awid(o_m_awid),
      .o_m_awlen(o_m_awlen),
      .o_m_wvalid(o_m_wvalid),
      .i_m_wready(i_m_wready),
      .o_m_wlast(o_m_wlast),
      .i_m_bvalid(i_m_bvalid),
      .i_m_bid(i_m_bid)
  );

endmodule
