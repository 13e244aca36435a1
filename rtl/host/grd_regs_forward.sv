// Forwarded register windows and the wait for their answers
//
// An access to a window held by another unit is registered on that unit's
// request port for one cycle, and the window is then awaited until the unit
// answers. Only one access is ever in flight, so the answer of the awaited
// window is passed on as it arrives.
module grd_regs_forward
  import grd_pkg::*;
#(
    parameter int WINDOWS = 4,
    parameter int ADDR_W  = CODE_HOST_ADDR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Access to forward, with its window and the address each window takes
    input logic                               i_forward,
    input logic [    WINDOWS-1:0]             i_window,
    input logic                               i_write,
    input logic [    WINDOWS-1:0][ADDR_W-1:0] i_addr,
    input logic [AXIL_DATA_W-1:0]             i_wdata,

    // Request and answer of each window
    output logic     [WINDOWS-1:0]                  o_req_valid,
    output logic     [WINDOWS-1:0]                  o_req_write,
    output logic     [WINDOWS-1:0][     ADDR_W-1:0] o_req_addr,
    output logic     [WINDOWS-1:0][AXIL_DATA_W-1:0] o_req_wdata,
    input  reg_rsp_t [WINDOWS-1:0]                  i_rsp,

    // Answer of the awaited window
    output logic                   o_answer_valid,
    output logic                   o_answer_error,
    output logic [AXIL_DATA_W-1:0] o_answer_rdata,
    output logic                   o_busy
);

  logic [WINDOWS-1:0]                  req_valid_r;
  logic [WINDOWS-1:0]                  req_write_r;
  logic [WINDOWS-1:0][     ADDR_W-1:0] req_addr_r;
  logic [WINDOWS-1:0][AXIL_DATA_W-1:0] req_wdata_r;
  logic [WINDOWS-1:0]                  wait_r;

  // Requests and waits
  for (genvar w = 0; w < WINDOWS; w++) begin : g_window
    logic take;
    assign take = i_forward && i_window[w];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_valid_r[w] <= 1'b0;
        req_write_r[w] <= 1'b0;
        req_addr_r[w]  <= '0;
        req_wdata_r[w] <= '0;
        wait_r[w]      <= 1'b0;
      end else begin
        req_valid_r[w] <= take;
        if (take) begin
          req_write_r[w] <= i_write;
          req_addr_r[w]  <= i_addr[w];
          req_wdata_r[w] <= i_wdata;
        end
        if (take) begin
          wait_r[w] <= 1'b1;
        end else if (i_rsp[w].valid) begin
          wait_r[w] <= 1'b0;
        end
      end
    end

    // verilog_format: off
    a_answer_awaited: assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rsp[w].valid |-> wait_r[w])
      else $error("%m: answer of window %0d with no access forwarded", w);
    // verilog_format: on
  end

  assign o_req_valid = req_valid_r;
  assign o_req_write = req_write_r;
  assign o_req_addr  = req_addr_r;
  assign o_req_wdata = req_wdata_r;

  // Answer, lowest window first
  always_comb begin
    o_answer_valid = 1'b0;
    o_answer_error = 1'b0;
    o_answer_rdata = '0;
    for (int w = WINDOWS - 1; w >= 0; w--) begin
      if (wait_r[w] && i_rsp[w].valid) begin
        o_answer_valid = 1'b1;
        o_answer_error = i_rsp[w].error;
        o_answer_rdata = i_rsp[w].rdata;
      end
    end
  end

  assign o_busy = |wait_r || |req_valid_r;

  // Forwarding checks
  // verilog_format: off
  a_one_window: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_forward |-> $onehot(i_window))
    else $error("%m: access forwarded to no window or to two");
  a_one_forward: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(wait_r))
    else $error("%m: two forwarded accesses in flight");
  // verilog_format: on

endmodule
