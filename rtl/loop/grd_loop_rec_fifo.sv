// Record FIFO of the loop engine
//
// Completed dump records wait here for the dump ring's writer. A record that
// finds the FIFO full is dropped and reported, even in a cycle in which the
// writer takes the head, so the loop engine never waits for memory.
module grd_loop_rec_fifo
  import grd_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_valid,
    input dump_rec_t i_record,

    output logic      o_rec_valid,
    input  logic      i_rec_ready,
    output dump_rec_t o_rec,
    output logic      o_rec_drop
);

  localparam int PTR_W = $clog2(DEPTH);

  dump_rec_t [DEPTH-1:0] rec_r;
  logic      [PTR_W-1:0] wr_r;
  logic      [PTR_W-1:0] rd_r;
  logic      [  PTR_W:0] count_r;
  logic                  full;
  logic                  push;
  logic                  pop;

  assign full        = count_r == (PTR_W + 1)'(DEPTH);
  assign push        = i_valid && !full;
  assign o_rec_valid = i_rst_n && count_r != '0;
  assign pop         = o_rec_valid && i_rec_ready;
  assign o_rec       = rec_r[rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r       <= '0;
      rd_r       <= '0;
      count_r    <= '0;
      o_rec_drop <= 1'b0;
    end else begin
      if (push) begin
        wr_r <= wr_r + 1'b1;
      end
      if (pop) begin
        rd_r <= rd_r + 1'b1;
      end
      count_r    <= count_r + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
      o_rec_drop <= i_valid && full;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      rec_r[wr_r] <= i_record;
    end
  end

  // FIFO checks
  // verilog_format: off
  a_record_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= (PTR_W + 1)'(DEPTH))
    else $error("%m: record FIFO past its depth");
  a_record_drop: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_drop |-> $past(i_valid && full))
    else $error("%m: a record dropped with room in the FIFO");
  a_record_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(o_rec))
    else $error("%m: record withdrawn or changed before it was taken");
  // verilog_format: on

endmodule
