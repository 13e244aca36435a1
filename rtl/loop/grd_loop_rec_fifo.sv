// Record FIFO of the loop engine
//
// Completed dump records wait here for the dump ring's writer. The FIFO holds
// a record of every channel with eight to spare, rounded up to a power of
// two, in a RAM behind grd_fifo. A record that finds it full is dropped and
// reported, even in a cycle in which the writer takes the head, so the loop
// engine never waits for memory.
module grd_loop_rec_fifo
  import grd_pkg::*;
#(
    parameter int NUM_CHANNELS = LARGE_CHANNELS,
    parameter int DEPTH = 1 << $clog2(NUM_CHANNELS + 8)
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

  localparam int REC_W = $bits(dump_rec_t);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               ready;
  logic [  REC_W-1:0] head;
  logic [COUNT_W-1:0] count;

  grd_fifo #(
      .WIDTH(REC_W),
      .DEPTH(DEPTH)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(ready),
      .i_data (REC_W'(i_record)),
      .o_valid(o_rec_valid),
      .i_ready(i_rec_ready),
      .o_data (head),
      .o_count(count)
  );

  assign o_rec = dump_rec_t'(head);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rec_drop <= 1'b0;
    end else begin
      o_rec_drop <= i_valid && !ready;
    end
  end

  // FIFO checks
  // verilog_format: off
  a_record_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count) <= DEPTH)
    else $error("%m: record FIFO past its depth");
  a_record_drop: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_drop |-> $past(i_valid && 32'(count) == DEPTH))
    else $error("%m: a record dropped with room in the FIFO");
  a_record_held: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(o_rec))
    else $error("%m: record withdrawn or changed before it was taken");
  // verilog_format: on

endmodule
