// Acquisition at the top: a search hands off to a channel that pulls in and tracks, a full, a
// disabled and a wrapping acquisition ring, a port reset during the capture, the search time of
// the build and the reacquisition queue; +CASE=<name> picks the case
module tb_top_acq;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_loop_top.svh"

`ifdef GRD_TOP_LARGE
  localparam int FFT_N = LARGE_FFT_POINTS;
`else
  localparam int FFT_N = SMALL_FFT_POINTS;
`endif
  localparam real       BIN_HZ = 4.092e6 / real'(FFT_N);
  localparam bit [15:0] REG_ACQ_CMD = 16'h0A04;
  localparam bit [15:0] REG_ACQ_STATUS = 16'h0A08;
  localparam bit [15:0] REG_ACQ_CYCLES = 16'h0A50;
  localparam bit [15:0] REG_ACQ_RECORDS = 16'h0A54;
  localparam bit [31:0] ACQ_RING_BASE = 32'h9000_0000;
  localparam int        ACQ_RING_LOG2 = 12;

  grd_acq_model  acq_model;
  grd_acq_regs   acq_regs;
  grd_ring_model acq_ring;
  grd_acq_rec    acq_got[$];
  int unsigned   acq_records = 0;
  string         case_name;

  localparam bit [15:0] REG_ACQ_CTRL = 16'h0A00;
  localparam bit [15:0] REG_ACQ_REFUSED = 16'h0A48;
  localparam bit [15:0] REG_ACQ_REACQ_DROPS = 16'h0A4C;
  localparam int        ACQ_REC_BYTES = 16 * ACQ_BEATS;
  localparam int        WRAP_RECORDS = 200;

  // Next record the host has not read yet; it may run ahead of RPTR
  longint unsigned acq_seen = 0;

  // Channels that stop with REACQ_EN clear and set, with the samples between their STARTs
  localparam int HOST_CHANNELS[2] = '{1, 2};
  localparam int QUEUE_CHANNELS[5] = '{3, 4, 5, 6, 7};
  localparam int STAGGER = 6144;

  grd_acq_reacq_queue reacq_queue;
  bit                 reacq_watch[NC];
  int unsigned        reacq_handled[NC];

  // Acquisition ring: enabled, or set up but left disabled
  task automatic acq_ring_setup(bit enable);
    acq_ring = new(RING_ACQ, 16 * ACQ_BEATS);
    acq_ring.base = ACQ_RING_BASE;
    acq_ring.size_log2 = ACQ_RING_LOG2;
    wr(ring_reg(RING_ACQ, REG_RING_CTRL), 32'(ACQ_RING_LOG2) << 8);
    wr(ring_reg(RING_ACQ, REG_RING_BASE), ACQ_RING_BASE);
    wr(ring_reg(RING_ACQ, REG_RING_CTRL), (32'(ACQ_RING_LOG2) << 8) | 32'h2);
    if (enable) wr(ring_reg(RING_ACQ, REG_RING_CTRL), (32'(ACQ_RING_LOG2) << 8) | 32'h1);
  endtask

  task automatic acq_init();
    loop_init();
    acq_model = new(FFT_N, NP);
    acq_regs = new(FFT_N);
    acq_ring_setup(1);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_ACQ_DONE);
  endtask

  `include "grd_top_acq_checks.svh"
  `include "grd_top_acq_cases.svh"

  initial begin
    grd_top_acq_cases cases;
    watchdog_cycles = 10_000_000;
    #1;
    if (!$value$plusargs("CASE=%s", case_name)) begin
      $display("TEST FAILED: no case given, run with +CASE=<name>");
      $fatal(1, "no case");
    end
    if (case_name == "ring_wrap" || case_name == "reacq_rejump") watchdog_cycles = 20_000_000;
    acq_init();
    cases = new();
    cases.run(case_name);
    cases.acq_ring_read();
    check(acq_got.size() == 0, $sformatf("%0d acquisition records nobody expected", acq_got.size()));
    finish_test();
  end
endmodule
