// Sample-domain write side of one front-end port
//
// Every sample clock edge out of reset offers one sample to the port's
// asynchronous FIFO. A sample that meets a full FIFO is dropped, and the
// length of the run travels with the next accepted sample, where a run of all
// ones marks the first sample after a reset or after the core was away. Every
// sample also carries the low bits of its edge count for array pairing.
module grd_ingest_wr
  import grd_pkg::*;
(
    input  logic                  i_smp_clk,
    input  logic                  i_smp_rst_n,
    input  logic      [RAW_W-1:0] i_smp_i,
    input  logic      [RAW_W-1:0] i_smp_q,
    input  logic                  i_time_mark,
    input  logic                  i_core_rst_n,
    output logic                  o_fifo_rst_n,
    input  logic                  i_ready,
    input  logic                  i_peer_down,
    output logic                  o_valid,
    output fe_entry_t             o_entry
);

  logic                  mark_sync;
  logic                  mark_prev_r;
  logic                  core_up;
  logic [DROP_RUN_W-1:0] run_r;
  logic                  drop;
  logic [     TAG_W-1:0] tag_r;

  // FIFO write-side reset
  // The FIFO's write side is reset only while the core is in reset too, as at
  // power-up. A reset of the sample domain alone leaves it running, so the
  // first sample after the release is taken at once instead of waiting for the
  // FIFO's reset handshake; the core drops what is left from before the reset
  // and waits for the restart mark. The core reset asserts this reset at once
  // and releases it through the synchronizer, so the release is synchronous.
  grd_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_core_sync (
      .i_clk  (i_smp_clk),
      .i_rst_n(i_core_rst_n),
      .i_d    (1'b1),
      .o_q    (core_up)
  );

  assign o_fifo_rst_n = i_smp_rst_n || (i_core_rst_n && core_up);

  // Time-mark synchronizer and edge detect
  grd_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_mark_sync (
      .i_clk  (i_smp_clk),
      .i_rst_n(i_smp_rst_n),
      .i_d    (i_time_mark),
      .o_q    (mark_sync)
  );

  always_ff @(posedge i_smp_clk) begin
    if (!i_smp_rst_n) begin
      mark_prev_r <= 1'b0;
    end else begin
      mark_prev_r <= mark_sync;
    end
  end

  // Drop run
  // The run saturates at all ones, which is also the restart mark after a reset
  // or while the core side is down. An edge in reset offers no sample and drops
  // none, although the FIFO's write side can then still read up and not ready
  // when the core reset is asserted as well.
  assign drop = o_valid && !i_ready && !i_peer_down;

  always_ff @(posedge i_smp_clk) begin
    if (!i_smp_rst_n || i_peer_down) begin
      run_r <= '1;
    end else if (i_ready) begin
      run_r <= '0;
    end else if (run_r != '1) begin
      run_r <= run_r + DROP_RUN_W'(1);
    end
  end

  // Edge count, whatever happens to the sample
  always_ff @(posedge i_smp_clk) begin
    if (!i_smp_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= tag_r + TAG_W'(1);
    end
  end

  // FIFO entry
  assign o_valid       = i_smp_rst_n;
  assign o_entry.tag   = tag_r;
  assign o_entry.drops = run_r;
  assign o_entry.mark  = mark_sync && !mark_prev_r;
  assign o_entry.i     = i_smp_i;
  assign o_entry.q     = i_smp_q;

  // Run checks
  // verilog_format: off
  a_run_saturates: assert property (@(posedge i_smp_clk) disable iff (!i_smp_rst_n)
      drop && run_r == '1 |=> run_r == '1)
    else $error("%m: drop run wrapped");
  a_run_counts: assert property (@(posedge i_smp_clk) disable iff (!i_smp_rst_n)
      drop && run_r != '1 |=> run_r == $past(run_r) + DROP_RUN_W'(1))
    else $error("%m: dropped sample not counted");
  a_run_restarts: assert property (@(posedge i_smp_clk) disable iff (!i_smp_rst_n)
      o_valid && i_ready |=> run_r == '0)
    else $error("%m: drop run kept after an accepted sample");
  a_tag_counts: assert property (@(posedge i_smp_clk) disable iff (!i_smp_rst_n)
      $past(i_smp_rst_n) |-> tag_r == $past(tag_r) + TAG_W'(1))
    else $error("%m: edge count skipped an edge");
  a_no_push_in_reset: assert property (@(posedge i_smp_clk)
      !i_smp_rst_n |-> !o_valid)
    else $error("%m: sample offered while the sample domain is in reset");
  // verilog_format: on

endmodule
