// Array combiner: one beam per port from the element samples of each round
module grd_array
  import grd_pkg::*;
  import grd_array_pkg::*;
#(
    parameter int NUM_PORTS = LARGE_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Element samples in, beams out
    input  arr_smp_t i_smp,
    output arr_smp_t o_smp,

    // Array state from the ingest and the time base
    input logic                      i_array_up,
    input arr_link_t                 i_link,
    input logic      [SMP_IDX_W-1:0] i_tic_next,

    // Host window
    input  reg_req_t  i_reg_req,
    output reg_rsp_t  o_reg_rsp,
    output arr_ctrl_t o_ctrl,

    // Commit of each beam, for the dump flag
    output logic [NUM_PORTS-1:0]                o_commit,
    output logic [NUM_PORTS-1:0][SMP_IDX_W-1:0] o_commit_index,

    // Interrupt causes
    output logic o_irq_down,
    output logic o_irq_limit
);

  // Interim pass-through until the combiner lands
  assign o_smp          = i_smp;
  assign o_ctrl         = '0;
  assign o_commit       = '0;
  assign o_commit_index = '0;
  assign o_irq_down     = 1'b0;
  assign o_irq_limit    = 1'b0;

  always_ff @(posedge i_clk) begin
    o_reg_rsp.valid <= i_rst_n && i_reg_req.valid;
    o_reg_rsp.error <= 1'b0;
    o_reg_rsp.rdata <= '0;
  end

  logic unused;
  assign unused = ^{i_array_up, i_link, i_tic_next, i_reg_req};

endmodule
