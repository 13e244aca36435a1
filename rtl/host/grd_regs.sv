// Register file of the host slave
//
// One access at a time arrives from the slave and gets exactly one response.
// The address windows are decoded here, in one place. Register groups held
// here answer in the next cycle, and the windows of the channel controller,
// code RAM, loop engine and acquisition engine are forwarded, their answers
// passed back a cycle after they arrive.
module grd_regs
  import grd_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS,
    parameter int NUM_CHANNELS = LARGE_CHANNELS,
    parameter int NUM_ENGINES = LARGE_ENGINES,
    parameter int FFT_POINTS = LARGE_FFT_POINTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access from the slave
    input  logic                   i_req_valid,
    input  logic                   i_req_write,
    input  logic [AXIL_ADDR_W-1:0] i_req_addr,
    input  logic [AXIL_DATA_W-1:0] i_req_wdata,
    input  logic                   i_req_strb_full,
    output logic                   o_rsp_valid,
    output logic                   o_rsp_error,
    output logic [AXIL_DATA_W-1:0] o_rsp_rdata,

    // Front end
    output port_cfg_t    [NUM_PORTS-1:0]                                o_port_cfg,
    input  port_status_t [NUM_PORTS-1:0]                                i_port_status,
    input  logic         [NUM_PORTS-1:0][HIST_BINS-1:0][HIST_CNT_W-1:0] i_hist,
    output tb_cfg_t                                                     o_tb_cfg,
    input  tb_status_t                                                  i_tb_status,
    input  logic         [NUM_PORTS-1:0]                                i_set_overflow,
    input  logic         [NUM_PORTS-1:0]                                i_set_discontinuity,

    // Channel controller, code RAM and loop engine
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
    output logic                    o_cmd_wptr_stop,

    // Engines
    input logic [NUM_ENGINES-1:0][31:0] i_stall_count,

    // Interrupt registers
    input  logic [IRQ_W-1:0] i_irq_status,
    input  logic [IRQ_W-1:0] i_irq_enable,
    output logic             o_irq_clear_valid,
    output logic [IRQ_W-1:0] o_irq_clear,
    output logic             o_irq_enable_valid,
    output logic [IRQ_W-1:0] o_irq_enable
);

  // Windows held by other units
  localparam int FWD_CHAN = 0;
  localparam int FWD_CODE = 1;
  localparam int FWD_LOOP = 2;
  localparam int FWD_ACQ = 3;
  localparam int FWD_ARR = 4;
  localparam int FORWARDS = 5;

  // Code window words, byte address bits [7:2]
  localparam logic [5:0] C_ADDR = 6'h00;
  localparam logic [5:0] C_DATA = 6'h01;

  logic [         7:0] page;
  logic [         5:0] word;
  logic                global_sel;
  logic                port_sel;
  logic                hist_sel;
  logic                time_sel;
  logic                ring_sel;
  logic                code_sel;
  logic [FORWARDS-1:0] to_unit;
  logic                wr;
  logic                rd;

  assign page = i_req_addr[15:8];
  assign word = i_req_addr[7:2];

  // Every window is claimed here and nowhere else. A group held here adds a
  // select, a module and a read data term below. A group held by another unit
  // adds a bit of to_unit and its request and answer at the forwarding.
  assign global_sel = page == 8'h00;
  assign port_sel = page == 8'h01;
  assign hist_sel = page == 8'h02;
  assign time_sel = page == 8'h03;
  assign ring_sel = page == 8'h04 && !i_req_addr[7];
  assign code_sel = page == 8'h07;
  assign to_unit[FWD_CHAN] = (i_req_addr >= 16'h0500 && i_req_addr < 16'h0700)
      || (i_req_addr >= 16'h1000 && i_req_addr < 16'h4000);
  assign to_unit[FWD_CODE] = code_sel && word == C_DATA;
  assign to_unit[FWD_LOOP] = (i_req_addr >= 16'h0800 && i_req_addr < 16'h0A00)
      || (i_req_addr >= 16'h0C00 && i_req_addr < 16'h1000);
  assign to_unit[FWD_ACQ] = i_req_addr >= 16'h0A00 && i_req_addr < 16'h0B00;
  assign to_unit[FWD_ARR] = i_req_addr >= 16'h4000 && i_req_addr < 16'h5000;

  assign wr = i_req_valid && i_req_write && i_req_strb_full;
  assign rd = i_req_valid && !i_req_write;

  // Global, interrupt and time base registers
  logic [AXIL_DATA_W-1:0] global_rdata;
  logic                   global_refuse;

  grd_regs_global #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ENGINES (NUM_ENGINES),
      .FFT_POINTS  (FFT_POINTS)
  ) u_global (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr              (wr),
      .i_rd              (rd),
      .i_global_sel      (global_sel),
      .i_time_sel        (time_sel),
      .i_word            (word),
      .i_wdata           (i_req_wdata),
      .o_rdata           (global_rdata),
      .o_refuse          (global_refuse),
      .o_tb_cfg          (o_tb_cfg),
      .i_tb_status       (i_tb_status),
      .i_stall_count     (i_stall_count),
      .i_irq_status      (i_irq_status),
      .i_irq_enable      (i_irq_enable),
      .o_irq_clear_valid (o_irq_clear_valid),
      .o_irq_clear       (o_irq_clear),
      .o_irq_enable_valid(o_irq_enable_valid),
      .o_irq_enable      (o_irq_enable)
  );

  // Port and histogram registers
  logic [AXIL_DATA_W-1:0] port_rdata;

  grd_regs_port #(
      .NUM_PORTS(NUM_PORTS)
  ) u_port (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_wr               (wr),
      .i_port_sel         (port_sel),
      .i_hist_sel         (hist_sel),
      .i_word             (word),
      .i_wdata            (i_req_wdata),
      .o_rdata            (port_rdata),
      .o_port_cfg         (o_port_cfg),
      .i_port_status      (i_port_status),
      .i_hist             (i_hist),
      .i_set_overflow     (i_set_overflow),
      .i_set_discontinuity(i_set_discontinuity)
  );

  // Ring registers
  logic [AXIL_DATA_W-1:0] ring_rdata;

  grd_regs_ring u_ring (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr           (wr),
      .i_sel          (ring_sel),
      .i_word         (i_req_addr[6:2]),
      .i_wdata        (i_req_wdata),
      .o_rdata        (ring_rdata),
      .o_ring_cfg     (o_ring_cfg),
      .o_ring_clear   (o_ring_clear),
      .i_ring_status  (i_ring_status),
      .i_ring_full    (i_ring_full),
      .i_ring_resp    (i_ring_resp),
      .i_ring_stop    (i_ring_stop),
      .i_cmd_idle     (i_cmd_idle),
      .o_cmd_wptr_stop(o_cmd_wptr_stop)
  );

  // Refused writes: partial strobes at every address, and a tic period out
  // of range
  logic refused;
  assign refused = i_req_write && (!i_req_strb_full || global_refuse);

  // Code window address, advanced by every CODE_DATA access
  logic [CODE_HOST_ADDR_W-1:0] code_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_addr_r <= '0;
    end else if (wr && code_sel && word == C_ADDR) begin
      code_addr_r <= i_req_wdata[CODE_HOST_ADDR_W-1:0];
    end else if (i_req_valid && to_unit[FWD_CODE] && !refused) begin
      code_addr_r <= code_addr_r + 1'b1;
    end
  end

  // Read data of the registers held here
  logic [AXIL_DATA_W-1:0] local_rdata;

  always_comb begin
    local_rdata = '0;
    case (1'b1)
      global_sel, time_sel: local_rdata = global_rdata;
      port_sel, hist_sel: local_rdata = port_rdata;
      ring_sel: local_rdata = ring_rdata;
      code_sel: local_rdata = word == C_ADDR ? 32'(code_addr_r) : '0;
      default: ;
    endcase
  end

  // Forwarded windows. The channel, loop, acquisition and array windows take word
  // address bits [13:2], the code window its own address register.
  localparam int FWD_ADDR_W = CODE_HOST_ADDR_W;

  logic                                        forward;
  logic     [   FORWARDS-1:0][ FWD_ADDR_W-1:0] fwd_addr;
  logic     [   FORWARDS-1:0]                  fwd_valid;
  logic     [   FORWARDS-1:0]                  fwd_write;
  logic     [   FORWARDS-1:0][ FWD_ADDR_W-1:0] fwd_req_addr;
  logic     [   FORWARDS-1:0][AXIL_DATA_W-1:0] fwd_wdata;
  reg_rsp_t [   FORWARDS-1:0]                  fwd_rsp;
  logic                                        answer_valid;
  logic                                        answer_error;
  logic     [AXIL_DATA_W-1:0]                  answer_rdata;
  logic                                        forward_busy;

  assign forward = i_req_valid && !refused && |to_unit;

  always_comb begin
    for (int f = 0; f < FORWARDS; f++) begin
      fwd_addr[f] = FWD_ADDR_W'(i_req_addr[13:2]);
    end
    fwd_addr[FWD_CODE] = code_addr_r;
    fwd_rsp[FWD_CHAN]  = i_chan_rsp;
    fwd_rsp[FWD_CODE]  = i_code_rsp;
    fwd_rsp[FWD_LOOP]  = i_loop_rsp;
    fwd_rsp[FWD_ACQ]   = i_acq_rsp;
    fwd_rsp[FWD_ARR]   = i_arr_rsp;
  end

  grd_regs_forward #(
      .WINDOWS(FORWARDS),
      .ADDR_W (FWD_ADDR_W)
  ) u_forward (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_forward     (forward),
      .i_window      (to_unit),
      .i_write       (i_req_write),
      .i_addr        (fwd_addr),
      .i_wdata       (i_req_wdata),
      .o_req_valid   (fwd_valid),
      .o_req_write   (fwd_write),
      .o_req_addr    (fwd_req_addr),
      .o_req_wdata   (fwd_wdata),
      .i_rsp         (fwd_rsp),
      .o_answer_valid(answer_valid),
      .o_answer_error(answer_error),
      .o_answer_rdata(answer_rdata),
      .o_busy        (forward_busy)
  );

  function automatic reg_req_t unit_req(logic valid, logic write, logic [11:0] addr,
                                        logic [AXIL_DATA_W-1:0] wdata);
    unit_req.valid = valid;
    unit_req.write = write;
    unit_req.addr  = addr;
    unit_req.wdata = wdata;
  endfunction

  assign o_chan_req = unit_req(
      fwd_valid[FWD_CHAN], fwd_write[FWD_CHAN], fwd_req_addr[FWD_CHAN][11:0], fwd_wdata[FWD_CHAN]
  );
  assign o_loop_req = unit_req(
      fwd_valid[FWD_LOOP], fwd_write[FWD_LOOP], fwd_req_addr[FWD_LOOP][11:0], fwd_wdata[FWD_LOOP]
  );
  assign o_acq_req = unit_req(
      fwd_valid[FWD_ACQ], fwd_write[FWD_ACQ], fwd_req_addr[FWD_ACQ][11:0], fwd_wdata[FWD_ACQ]
  );
  assign o_arr_req = unit_req(
      fwd_valid[FWD_ARR], fwd_write[FWD_ARR], fwd_req_addr[FWD_ARR][11:0], fwd_wdata[FWD_ARR]
  );
  assign o_code_req.valid = fwd_valid[FWD_CODE];
  assign o_code_req.write = fwd_write[FWD_CODE];
  assign o_code_req.addr = fwd_req_addr[FWD_CODE];
  assign o_code_req.wdata = fwd_wdata[FWD_CODE];

  // Responses
  logic                   rsp_valid_r;
  logic                   rsp_error_r;
  logic [AXIL_DATA_W-1:0] rsp_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_error_r <= 1'b0;
      rsp_rdata_r <= '0;
    end else begin
      rsp_valid_r <= 1'b0;
      if (i_req_valid && !forward) begin
        rsp_valid_r <= 1'b1;
        rsp_error_r <= refused;
        rsp_rdata_r <= i_req_write ? '0 : local_rdata;
      end else if (answer_valid) begin
        rsp_valid_r <= 1'b1;
        rsp_error_r <= answer_error;
        rsp_rdata_r <= answer_rdata;
      end
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_error = rsp_error_r;
  assign o_rsp_rdata = rsp_rdata_r;

  // One access at a time, one answer each
  logic busy;
  assign busy = rsp_valid_r || forward_busy;

  // verilog_format: off
  a_one_access: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> !busy)
    else $error("%m: access while the previous one is unanswered");
  a_chan_in_time: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chan_req.valid |-> ##[0:8] i_chan_rsp.valid)
    else $error("%m: channel controller did not answer within 8 cycles");
  a_one_window: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({global_sel, port_sel, hist_sel, time_sel, ring_sel, code_sel, to_unit[FWD_CHAN],
        to_unit[FWD_LOOP], to_unit[FWD_ACQ], to_unit[FWD_ARR]}))
    else $error("%m: an address claimed by two windows");
  // verilog_format: on

endmodule
