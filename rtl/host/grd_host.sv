// Host slave: AXI4-Lite front, register file and interrupts
//
// Write address and write data are taken independently and held until the
// write response is accepted, and one read is held until its data is accepted.
// The register file takes one access at a time, so a pending write and a
// pending read take turns. The ready outputs are gated by the reset, which
// keeps them low during reset and lets a transfer in on the first cycle after.
module grd_host
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int NUM_CHANNELS = LARGE_CHANNELS,
    parameter int NUM_ENGINES = LARGE_ENGINES,
    parameter int FFT_POINTS = LARGE_FFT_POINTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                   i_s_awvalid,
    output logic                   o_s_awready,
    input  logic [AXIL_ADDR_W-1:0] i_s_awaddr,
    input  logic [            2:0] i_s_awprot,
    input  logic                   i_s_wvalid,
    output logic                   o_s_wready,
    input  logic [AXIL_DATA_W-1:0] i_s_wdata,
    input  logic [            3:0] i_s_wstrb,
    output logic                   o_s_bvalid,
    input  logic                   i_s_bready,
    output logic [            1:0] o_s_bresp,
    input  logic                   i_s_arvalid,
    output logic                   o_s_arready,
    input  logic [AXIL_ADDR_W-1:0] i_s_araddr,
    input  logic [            2:0] i_s_arprot,
    output logic                   o_s_rvalid,
    input  logic                   i_s_rready,
    output logic [AXIL_DATA_W-1:0] o_s_rdata,
    output logic [            1:0] o_s_rresp,

    // Front end
    output port_cfg_t    [NUM_PORTS-1:0]                                o_port_cfg,
    input  port_status_t [NUM_PORTS-1:0]                                i_port_status,
    input  logic         [NUM_PORTS-1:0][HIST_BINS-1:0][HIST_CNT_W-1:0] i_hist,
    output tb_cfg_t                                                     o_tb_cfg,
    input  tb_status_t                                                  i_tb_status,
    input  logic         [NUM_PORTS-1:0]                                i_port_down,
    input  logic         [NUM_PORTS-1:0]                                i_evt_overflow,
    input  logic                                                        i_evt_mark,
    input  logic                                                        i_tic,

    // Channel controller, code RAM, loop engine and acquisition engine
    output reg_req_t       o_chan_req,
    input  reg_rsp_t       i_chan_rsp,
    output code_host_req_t o_code_req,
    input  reg_rsp_t       i_code_rsp,
    output reg_req_t       o_loop_req,
    input  reg_rsp_t       i_loop_rsp,
    output reg_req_t       o_acq_req,
    input  reg_rsp_t       i_acq_rsp,
    output reg_req_t       o_arr_req,
    input  reg_rsp_t       i_arr_rsp,

    // Rings
    output ring_cfg_t    [3:0]      o_ring_cfg,
    output logic         [3:0]      o_ring_clear,
    input  ring_status_t [3:0]      i_ring_status,
    input  logic         [3:0]      i_ring_full,
    input  logic         [3:0][1:0] i_ring_resp,
    input  logic         [3:0]      i_ring_stop,
    input  logic                    i_cmd_idle,
    input  logic         [2:0]      i_evt_ring_thresh,

    // Interrupt causes from the other units
    input logic i_evt_overrun,
    input logic i_evt_cfg_error,
    input logic i_evt_cmd_reject,
    input logic i_evt_frozen_write,
    input logic i_evt_acq_done,
    input logic i_evt_reacq,
    input logic i_irq_array_down,
    input logic i_irq_array_limit,

    // Engines
    input logic [NUM_ENGINES-1:0][31:0] i_stall_count,

    output logic o_irq
);

  localparam logic [3:0] STRB_FULL = 4'hF;

  // Write address and data holding
  logic                   cmd_wptr_stop;
  logic                   aw_held_r;
  logic [AXIL_ADDR_W-1:0] aw_addr_r;
  logic                   w_held_r;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic                   w_strb_full_r;
  logic                   b_valid_r;
  logic                   b_error_r;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   b_fire;

  assign o_s_awready = i_rst_n && !aw_held_r;
  assign o_s_wready  = i_rst_n && !w_held_r;
  assign aw_fire     = i_s_awvalid && o_s_awready;
  assign w_fire      = i_s_wvalid && o_s_wready;
  assign b_fire      = b_valid_r && i_s_bready;

  // Read address holding
  logic                   ar_held_r;
  logic [AXIL_ADDR_W-1:0] ar_addr_r;
  logic                   r_valid_r;
  logic                   r_error_r;
  logic [AXIL_DATA_W-1:0] r_data_r;
  logic                   ar_fire;
  logic                   r_fire;

  assign o_s_arready = i_rst_n && !ar_held_r;
  assign ar_fire     = i_s_arvalid && o_s_arready;
  assign r_fire      = r_valid_r && i_s_rready;

  // Access scheduling, alternating when a write and a read both wait
  logic                   wr_pending_r;
  logic                   rd_pending_r;
  logic                   busy_r;
  logic                   busy_write_r;
  logic                   last_write_r;
  logic                   issue_write;
  logic                   issue_read;
  logic                   rsp_valid;
  logic                   rsp_error;
  logic [AXIL_DATA_W-1:0] rsp_rdata;

  always_comb begin
    issue_write = 1'b0;
    issue_read  = 1'b0;
    if (!busy_r) begin
      if (wr_pending_r && (!rd_pending_r || !last_write_r)) begin
        issue_write = 1'b1;
      end else if (rd_pending_r) begin
        issue_read = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r     <= 1'b0;
      aw_addr_r     <= '0;
      w_held_r      <= 1'b0;
      w_data_r      <= '0;
      w_strb_full_r <= 1'b0;
      b_valid_r     <= 1'b0;
      b_error_r     <= 1'b0;
      ar_held_r     <= 1'b0;
      ar_addr_r     <= '0;
      r_valid_r     <= 1'b0;
      r_error_r     <= 1'b0;
      r_data_r      <= '0;
      wr_pending_r  <= 1'b0;
      rd_pending_r  <= 1'b0;
      busy_r        <= 1'b0;
      busy_write_r  <= 1'b0;
      last_write_r  <= 1'b0;
    end else begin
      // Write channels
      if (aw_fire) begin
        aw_held_r <= 1'b1;
        aw_addr_r <= i_s_awaddr;
      end else if (b_fire) begin
        aw_held_r <= 1'b0;
      end
      if (w_fire) begin
        w_held_r      <= 1'b1;
        w_data_r      <= i_s_wdata;
        w_strb_full_r <= i_s_wstrb == STRB_FULL;
      end else if (b_fire) begin
        w_held_r <= 1'b0;
      end
      if ((aw_fire || aw_held_r) && (w_fire || w_held_r) && !wr_pending_r && !busy_write_r
          && !b_valid_r) begin
        wr_pending_r <= 1'b1;
      end else if (issue_write) begin
        wr_pending_r <= 1'b0;
      end

      // Read channels
      if (ar_fire) begin
        ar_held_r    <= 1'b1;
        ar_addr_r    <= i_s_araddr;
        rd_pending_r <= 1'b1;
      end else if (issue_read) begin
        rd_pending_r <= 1'b0;
      end else if (r_fire) begin
        ar_held_r <= 1'b0;
      end

      // Register file access
      if (issue_write || issue_read) begin
        busy_r       <= 1'b1;
        busy_write_r <= issue_write;
        last_write_r <= issue_write;
      end else if (rsp_valid) begin
        busy_r       <= 1'b0;
        busy_write_r <= 1'b0;
      end

      // Responses
      if (rsp_valid && busy_write_r) begin
        b_valid_r <= 1'b1;
        b_error_r <= rsp_error;
      end else if (b_fire) begin
        b_valid_r <= 1'b0;
      end
      if (rsp_valid && !busy_write_r) begin
        r_valid_r <= 1'b1;
        r_error_r <= rsp_error;
        r_data_r  <= rsp_rdata;
      end else if (r_fire) begin
        r_valid_r <= 1'b0;
      end
    end
  end

  assign o_s_bvalid = b_valid_r;
  assign o_s_bresp  = b_error_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign o_s_rvalid = r_valid_r;
  assign o_s_rresp  = r_error_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign o_s_rdata  = r_data_r;

  // Register file
  logic                 irq_clear_valid;
  logic [    IRQ_W-1:0] irq_clear;
  logic                 irq_enable_valid;
  logic [    IRQ_W-1:0] irq_enable_wdata;
  logic [    IRQ_W-1:0] irq_status;
  logic [    IRQ_W-1:0] irq_enable;
  logic [NUM_PORTS-1:0] set_overflow;

  // The live overflow level and the event pulse mean the same drop; either
  // sets the sticky bit, so the status does not depend on which one the front
  // end raises first
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_overflow
    assign set_overflow[p] = i_evt_overflow[p] || i_port_status[p].overflow;
  end

  grd_regs #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES),
      .FFT_POINTS  (FFT_POINTS)
  ) u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_req_valid        (issue_write || issue_read),
      .i_req_write        (issue_write),
      .i_req_addr         (issue_write ? aw_addr_r : ar_addr_r),
      .i_req_wdata        (w_data_r),
      .i_req_strb_full    (w_strb_full_r),
      .o_rsp_valid        (rsp_valid),
      .o_rsp_error        (rsp_error),
      .o_rsp_rdata        (rsp_rdata),
      .o_port_cfg         (o_port_cfg),
      .i_port_status      (i_port_status),
      .i_hist             (i_hist),
      .o_tb_cfg           (o_tb_cfg),
      .i_tb_status        (i_tb_status),
      .i_set_overflow     (set_overflow),
      .i_set_discontinuity(i_port_down),
      .o_chan_req         (o_chan_req),
      .i_chan_rsp         (i_chan_rsp),
      .o_code_req         (o_code_req),
      .i_code_rsp         (i_code_rsp),
      .o_loop_req         (o_loop_req),
      .i_loop_rsp         (i_loop_rsp),
      .o_acq_req          (o_acq_req),
      .i_acq_rsp          (i_acq_rsp),
      .o_arr_req          (o_arr_req),
      .i_arr_rsp          (i_arr_rsp),
      .o_ring_cfg         (o_ring_cfg),
      .o_ring_clear       (o_ring_clear),
      .i_ring_status      (i_ring_status),
      .i_ring_full        (i_ring_full),
      .i_ring_resp        (i_ring_resp),
      .i_ring_stop        (i_ring_stop),
      .i_cmd_idle         (i_cmd_idle),
      .o_cmd_wptr_stop    (cmd_wptr_stop),
      .i_stall_count      (i_stall_count),
      .i_irq_status       (irq_status),
      .i_irq_enable       (irq_enable),
      .o_irq_clear_valid  (irq_clear_valid),
      .o_irq_clear        (irq_clear),
      .o_irq_enable_valid (irq_enable_valid),
      .o_irq_enable       (irq_enable_wdata)
  );

  // Interrupt causes
  logic [IRQ_W-1:0] irq_set;

  always_comb begin
    irq_set                    = '0;
    irq_set[IRQ_DUMP_RING]     = i_evt_ring_thresh[RING_DUMP];
    irq_set[IRQ_MEAS_RING]     = i_evt_ring_thresh[RING_MEAS];
    irq_set[IRQ_ACQ_RING]      = i_evt_ring_thresh[RING_ACQ];
    irq_set[IRQ_TIC]           = i_tic;
    irq_set[IRQ_ACQ_DONE]      = i_evt_acq_done;
    irq_set[IRQ_REACQ]         = i_evt_reacq;
    irq_set[IRQ_OVERRUN]       = i_evt_overrun;
    irq_set[IRQ_FIFO_OVERFLOW] = |set_overflow;
    irq_set[IRQ_CMD_REJECT]    = i_evt_cmd_reject;
    irq_set[IRQ_AXI_ERROR]     = |i_ring_stop || cmd_wptr_stop;
    irq_set[IRQ_CFG_ERROR]     = i_evt_cfg_error;
    irq_set[IRQ_PORT_DOWN]     = |i_port_down;
    irq_set[IRQ_TIME_MARK]     = i_evt_mark;
    irq_set[IRQ_FROZEN_WRITE]  = i_evt_frozen_write;
    irq_set[IRQ_ARRAY_DOWN]    = i_irq_array_down;
    irq_set[IRQ_ARRAY_LIMIT]   = i_irq_array_limit;
  end

  grd_irq u_irq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_set         (irq_set),
      .i_clear_valid (irq_clear_valid),
      .i_clear       (irq_clear),
      .i_enable_valid(irq_enable_valid),
      .i_enable      (irq_enable_wdata),
      .o_status      (irq_status),
      .o_enable      (irq_enable),
      .o_irq         (o_irq)
  );

  // The protection attributes carry nothing this block checks
  logic unused_prot;
  assign unused_prot = ^{i_s_awprot, i_s_arprot};

  // AXI4-Lite handshake checks
  // verilog_format: off
  a_ready_low_in_reset: assert property (@(posedge i_clk)
      !i_rst_n |-> !o_s_awready && !o_s_wready && !o_s_arready)
    else $error("%m: slave ready during reset");
  a_bvalid_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(o_s_bresp))
    else $error("%m: write response withdrawn or changed before it was taken");
  a_rvalid_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(o_s_rdata) && $stable(o_s_rresp))
    else $error("%m: read data withdrawn or changed before it was taken");
  a_b_after_aw_w: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid |-> aw_held_r && w_held_r)
    else $error("%m: write response without address and data");
  a_r_after_ar: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid |-> ar_held_r)
    else $error("%m: read data without an address");
  a_rsp_expected: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_valid |-> busy_r)
    else $error("%m: register answer with no access issued");
  // verilog_format: on

endmodule
