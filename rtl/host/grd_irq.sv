// Interrupt status, enables and the level interrupt output
module grd_irq
  import grd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Causes raised by the hardware, one-cycle pulses
    input logic [IRQ_W-1:0] i_set,

    // Host writes
    input logic             i_clear_valid,
    input logic [IRQ_W-1:0] i_clear,
    input logic             i_enable_valid,
    input logic [IRQ_W-1:0] i_enable,

    output logic [IRQ_W-1:0] o_status,
    output logic [IRQ_W-1:0] o_enable,
    output logic             o_irq
);

  logic [IRQ_W-1:0] status_r;
  logic [IRQ_W-1:0] status_nxt;
  logic [IRQ_W-1:0] enable_r;
  logic [IRQ_W-1:0] enable_nxt;
  logic             irq_r;

  // A cause raised in the cycle the host clears it stays set
  always_comb begin
    status_nxt = status_r;
    if (i_clear_valid) begin
      status_nxt = status_nxt & ~i_clear;
    end
    status_nxt = status_nxt | i_set;
    enable_nxt = i_enable_valid ? i_enable : enable_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      enable_r <= '0;
      irq_r    <= 1'b0;
    end else begin
      status_r <= status_nxt;
      enable_r <= enable_nxt;
      irq_r    <= |(status_nxt & enable_nxt);
    end
  end

  assign o_status = status_r;
  assign o_enable = enable_r;
  assign o_irq    = irq_r;

  // Status and output checks
  // verilog_format: off
  a_set_wins: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_set != '0 |=> (status_r & $past(i_set)) == $past(i_set))
    else $error("%m: a raised cause was lost");
  a_irq_level: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_irq == |(status_r & enable_r))
    else $error("%m: interrupt output disagrees with status and enables");
  // verilog_format: on

endmodule
