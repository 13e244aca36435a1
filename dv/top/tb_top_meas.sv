// Measurement tics at the top level against the channel and measurement models; +CASE=<name> picks the case
module tb_top_meas;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam bit [31:0] MEAS_BASE = 32'h9000_0000;
  localparam int MEAS_LOG2 = 14;

  // Tics in the order they fired; a port that went down during the tic, with its first
  // incomplete block and whether the time base had passed the tic then
  typedef struct {
    longint unsigned index;
    bit              measured;
    int              down_port;
    longint unsigned down_block;
    bit              down_past_tic;
  } grd_tic_plan_t;

  grd_meas_model   meas;
  grd_chan_model   scratch;
  grd_tic_plan_t   plan[$];
  // Time base before and after each channel's STOP, and the block of a pass that overran
  longint unsigned stop_t_lo[NC];
  longint unsigned stop_t_hi[NC];
  bit              overrun_valid[NC];
  longint unsigned overrun_block[NC];
  bit              consuming = 1;
  bit              consumer_running = 0;
  string           test_case;
  // Ring 1 error: AW number of the failing burst (-1 for none) and the cycle ENABLE was set again
  int              meas_err_num = -1;
  longint unsigned meas_reenable_cycle = 0;
  // Bursts logged before a core reset belong to the old ring
  int              meas_burst_from = 0;
  bit [31:0]       meas_drops;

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
