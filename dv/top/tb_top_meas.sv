// Measurement tics at the top level against the channel and measurement models; +CASE=<name> picks the case
module tb_top_meas;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam bit [31:0] MEAS_BASE = 32'h9000_0000;
  localparam int MEAS_LOG2 = 14;

  // A tic as the testbench fired it. Each port that went down while it was open has its first
  // incomplete block and whether the time base had passed the tic then. Commands accepted after
  // the tic's gathering make no member, so only the first cmds_known of a channel count (-1: all).
  class grd_tic_plan;
    longint unsigned index;
    bit              measured;
    bit              down[NP];
    longint unsigned down_block[NP];
    bit              down_past_tic[NP];
    int              cmds_known[NC];

    function new(longint unsigned index, bit measured);
      this.index = index;
      this.measured = measured;
      for (int p = 0; p < NP; p++) begin
        down[p] = 0;
        down_block[p] = 0;
        down_past_tic[p] = 0;
      end
      for (int ch = 0; ch < NC; ch++) cmds_known[ch] = -1;
    endfunction

    function void port_down(int p, longint unsigned block, bit past_tic);
      down[p] = 1;
      down_block[p] = block;
      down_past_tic[p] = past_tic;
    endfunction
  endclass

  grd_meas_model   meas;
  grd_chan_model   scratch;
  grd_tic_plan     plan[$];
  // Time base before and after each channel's STOP, and the block of a pass that overran
  longint unsigned stop_t_lo[NC];
  longint unsigned stop_t_hi[NC];
  bit              overrun_valid[NC];
  longint unsigned overrun_block[NC];
  // The channel's STOP in its runner stands for its port going down
  bit              port_stopped[NC];
  bit              consuming = 1;
  // Port models fed in time order with the drift rule
  bit              ordered_feed = 0;
  bit              consumer_running = 0;
  string           test_case;
  // Ring 1 error: AW number of the failing burst (-1 for none) and the cycle ENABLE was set again
  int              meas_err_num = -1;
  longint unsigned meas_reenable_cycle = 0;
  // Bursts logged before a core reset belong to the old ring
  int              meas_burst_from = 0;
  bit [31:0]       meas_drops;

  // The loop engine's dump input held on both sides of its handshake, so no dump is taken or lost
  task automatic hold_loop_input(bit hold);
    @(negedge clk);
    if (hold) begin
      force dut.u_gnss.u_loop.i_dump_valid = '0;
      force dut.u_gnss.u_loop.o_dump_ready = '0;
    end else begin
      release dut.u_gnss.u_loop.i_dump_valid;
      release dut.u_gnss.u_loop.o_dump_ready;
    end
  endtask

  `include "grd_meas_checks.svh"
  `include "grd_meas_cases.svh"

  initial begin
    grd_meas_cases cases;
    watchdog_cycles = 600_000;
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "snap";
    #1;
    e2e_init(0);
    cases = new();
    cases.run(test_case);
    finish_test();
  end
endmodule
