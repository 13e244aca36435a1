// Testbench of a port lost right after the sample that brings it up, on grd_frontend
//
// Every port runs at one sample rate with its own phase, and port 0 is the
// reference. Each trial takes one port down by a reset of its sample domain or
// by a stopped sample clock, brings it up with the next sample, and asserts the
// reset again right after the edge of that sample or of the one after it, at a
// sample-clock phase that walks against the core clock. Expected behaviour
// comes from the port rules alone, with a few cycles for the synchronizers.
// GRD_FLAP_LARGE selects the large build.
module tb_port_flap;
  import grd_pkg::*;

`ifdef GRD_FLAP_LARGE
  localparam int NP = LARGE_PORTS;
  localparam int NE = LARGE_ENGINES;
`else
  localparam int NP = SMALL_PORTS;
  localparam int NE = SMALL_ENGINES;
`endif
  localparam real CORE_PERIOD = 2.5;
  localparam real SMP_PERIOD = 1.0e9 / 32.736e6;
  localparam int TRIALS = 160;

  // Two synchronizer stages, the port down and the buffer, with margin
  localparam int RESET_SEEN = 12;

  // A restart mark crosses the FIFO and the pipeline in a few samples
  localparam int UP_SEEN = 200;
  localparam int WATCHDOG_SEEN = PORT_WATCHDOG_CYCLES + 60;

  // The time base must count at least this share of the samples of a hold
  localparam real T_SHARE = 0.8;

  logic                                                        clk = 1'b0;
  logic                                                        rst_n;
  logic         [       NP-1:0]                                smp_clk = '0;
  logic         [       NP-1:0]                                smp_rst_n = '0;
  logic         [       NP-1:0][    RAW_W-1:0]                 smp_i = '0;
  logic         [       NP-1:0][    RAW_W-1:0]                 smp_q = '0;
  port_cfg_t    [       NP-1:0]                                port_cfg;
  tb_cfg_t                                                     tb_cfg;
  port_status_t [       NP-1:0]                                port_status;
  logic         [       NP-1:0][HIST_BINS-1:0][HIST_CNT_W-1:0] hist;
  tb_status_t                                                  tb_status;
  logic                                                        pps;
  logic         [       NP-1:0][SMP_IDX_W-1:0]                 wr_index;
  logic         [       NP-1:0]                                port_up;
  logic         [       NP-1:0]                                port_down;
  logic                                                        tic;
  logic         [SMP_IDX_W-1:0]                                tic_index;
  logic         [       NP-1:0]                                evt_overflow;
  logic                                                        evt_mark;
  logic         [    ENG_W-1:0]                                slot;
  sbuf_rd_req_t [       NE-1:0]                                sbuf_req;
  sbuf_rd_rsp_t [       NE-1:0]                                sbuf_rsp;
  logic                                                        acq_valid;
  logic         [   PORT_W-1:0]                                acq_port;
  smp_t                                                        acq_smp;
  logic         [SMP_IDX_W-1:0]                                acq_index;
  reg_rsp_t                                                    arr_reg_rsp;
  logic         [       NP-1:0]                                arr_commit;
  logic         [       NP-1:0][SMP_IDX_W-1:0]                 arr_commit_index;
  logic                                                        irq_array_down;
  logic                                                        irq_array_limit;

  always #(CORE_PERIOD / 2.0) clk = ~clk;

  grd_frontend #(
      .NUM_PORTS  (NP),
      .NUM_ENGINES(NE)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_smp_clk         (smp_clk),
      .i_smp_rst_n       (smp_rst_n),
      .i_smp_i           (smp_i),
      .i_smp_q           (smp_q),
      .i_time_mark       (1'b0),
      .i_port_cfg        (port_cfg),
      .i_tb_cfg          (tb_cfg),
      .o_port_status     (port_status),
      .o_hist            (hist),
      .o_tb_status       (tb_status),
      .o_pps             (pps),
      .o_wr_index        (wr_index),
      .o_port_up         (port_up),
      .o_port_down       (port_down),
      .o_tic             (tic),
      .o_tic_index       (tic_index),
      .o_evt_overflow    (evt_overflow),
      .o_evt_mark        (evt_mark),
      .o_slot            (slot),
      .i_sbuf_req        (sbuf_req),
      .o_sbuf_rsp        (sbuf_rsp),
      .o_acq_smp_valid   (acq_valid),
      .o_acq_smp_port    (acq_port),
      .o_acq_smp         (acq_smp),
      .o_acq_smp_index   (acq_index),
      .i_arr_reg_req     ('0),
      .o_arr_reg_rsp     (arr_reg_rsp),
      .o_arr_commit      (arr_commit),
      .o_arr_commit_index(arr_commit_index),
      .o_irq_array_down  (irq_array_down),
      .o_irq_array_limit (irq_array_limit)
  );

  assign sbuf_req = '0;

  // Sample clocks
  // A clock that is started again begins at a random phase. The reset follows
  // its request on the next edge, so it changes just after an edge.
  bit  [NP-1:0] smp_run;
  bit  [NP-1:0] rst_req;
  real          smp_phase[NP];

  for (genvar p = 0; p < NP; p++) begin : g_smp
    initial begin
      forever begin
        wait (smp_run[p]);
        #(SMP_PERIOD * smp_phase[p]);
        while (smp_run[p]) begin
          smp_i[p] = RAW_W'($urandom);
          smp_q[p] = RAW_W'($urandom);
          #(SMP_PERIOD / 2.0);
          smp_clk[p] = 1'b1;
          smp_rst_n[p] <= rst_req[p];
          #(SMP_PERIOD / 2.0);
          smp_clk[p] = 1'b0;
        end
      end
    end
  end

  // Port rules, checked every core cycle
  longint unsigned cycle = 0;
  int              reset_age  [NP];
  int              stop_age   [NP];
  int              errors = 0;

  // Errors by kind
  typedef enum int {
    ERR_RESET,
    ERR_STOPPED,
    ERR_NOT_UP,
    ERR_TIME,
    ERR_CASE
  } err_kind_e;
  int kind_errors[ERR_CASE+1];

  function automatic void error(err_kind_e kind, string text);
    errors++;
    kind_errors[kind]++;
    if (kind_errors[kind] < 6) $display("ERROR: cycle %0d %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int p = 0; p < NP; p++) begin
      reset_age[p] <= smp_rst_n[p] ? 0 : reset_age[p] + 1;
      stop_age[p]  <= smp_run[p] ? 0 : stop_age[p] + 1;
      if (rst_n && reset_age[p] > RESET_SEEN && (port_up[p] || port_status[p].up)) begin
        error(ERR_RESET, $sformatf("port %0d up after %0d cycles in reset", p, reset_age[p]));
      end
      if (rst_n && stop_age[p] > WATCHDOG_SEEN && (port_up[p] || port_status[p].up)) begin
        error(ERR_STOPPED, $sformatf(
              "port %0d up %0d cycles after its clock stopped", p, stop_age[p]));
      end
    end
  end

  // Writes of the trial's port around its port down. A trial meets the case
  // when the sample that brought the port up is written after the port down.
  int trial_port;
  bit trial_open;
  bit trial_down_seen;
  bit trial_write_before;
  bit trial_write_after;

  always @(posedge clk) begin
    if (trial_open) begin
      if (acq_valid && acq_port == PORT_W'(trial_port)) begin
        if (trial_down_seen) trial_write_after <= 1'b1;
        else trial_write_before <= 1'b1;
      end
      if (port_down[trial_port]) trial_down_seen <= 1'b1;
    end
  end

  task automatic wait_edges(int p, int count);
    repeat (count) @(posedge smp_clk[p]);
    #0.1;
  endtask

  task automatic expect_up(int p, string when);
    int waited = 0;
    while (!port_up[p] && waited < UP_SEEN) begin
      @(posedge clk);
      waited++;
    end
    if (!port_up[p])
      error(ERR_NOT_UP, $sformatf("port %0d not up %0d cycles after %s", p, UP_SEEN, when));
  endtask

  // Hold port p in reset, checking that T keeps counting with the other ports
  // and follows the lowest-numbered one while p is the reference
  task automatic hold_reset(int p, int hold_cycles);
    longint unsigned t_start;
    longint unsigned counted;
    longint unsigned wanted;
    repeat (RESET_SEEN + 40) @(posedge clk);
    t_start = tb_status.now;
    repeat (hold_cycles) @(posedge clk);
    counted = tb_status.now - t_start;
    wanted  = longint'(T_SHARE * hold_cycles * CORE_PERIOD / SMP_PERIOD);
    if (counted < wanted) begin
      error(ERR_TIME, $sformatf(
            "T counted %0d samples in %0d cycles with port %0d in reset, at least %0d",
            counted,
            hold_cycles,
            p,
            wanted
            ));
    end
    if (tb_status.active_ref != PORT_W'(p == 0 ? 1 : 0)) begin
      error(ERR_TIME, $sformatf(
            "active reference %0d with port %0d in reset", tb_status.active_ref, p));
    end
  endtask

  int met;
  int met_by_cause  [2];
  int met_reference;

  initial begin
    int p;
    bit stop;
    bit late;
    int hold;

    port_cfg = '0;
    tb_cfg = '0;
    tb_cfg.ref_port = '0;
    rst_n = 1'b0;
    rst_req = '0;
    for (int k = 0; k < NP; k++) begin
      smp_phase[k] = $urandom_range(0, 999) / 1000.0;
    end
    trial_open = 1'b0;
    trial_port = 0;
    met = 0;
    met_by_cause = '{0, 0};
    met_reference = 0;

    // Power-up: both resets overlap, then every port comes up
    smp_run = '1;
    repeat (20) @(posedge clk);
    rst_req = '1;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    for (int k = 0; k < NP; k++) expect_up(k, "power-up");
    repeat (200) @(posedge clk);

    for (int trial = 0; trial < TRIALS; trial++) begin
      p    = trial % NP;
      stop = $urandom_range(0, 2) == 0;
      late = $urandom_range(0, 1) == 1;
      hold = $urandom_range(100, 600);

      // Take the port down
      if (stop) begin
        smp_run[p] = 1'b0;
        repeat (2600) @(posedge clk);
        if (port_up[p]) error(ERR_STOPPED, $sformatf("port %0d up with its clock stopped", p));
      end else begin
        rst_req[p] = 1'b0;
        wait_edges(p, 1);
        repeat (hold) @(posedge clk);
      end

      // Bring it up with one sample and lose it at once
      trial_port = p;
      trial_down_seen = 1'b0;
      trial_write_before = 1'b0;
      trial_write_after = 1'b0;
      trial_open = 1'b1;
      if (stop) begin
        // The reset request is seen on the next edge, so a clear request
        // asserts the reset right after the first edge
        rst_req[p]   = late;
        smp_phase[p] = $urandom_range(0, 999) / 1000.0;
        smp_run[p]   = 1'b1;
        wait_edges(p, 1);
        rst_req[p] = 1'b0;
      end else begin
        rst_req[p] = 1'b1;
        wait_edges(p, 1);
        if (late) wait_edges(p, 1);
        rst_req[p] = 1'b0;
      end
      wait_edges(p, 1);

      hold_reset(p, $urandom_range(400, 800));
      trial_open = 1'b0;
      if (trial_down_seen && trial_write_after && !trial_write_before) begin
        met++;
        met_by_cause[stop]++;
        if (p == 0) met_reference++;
      end

      // Release for good
      rst_req[p] = 1'b1;
      wait_edges(p, 1);
      expect_up(p, "a reset release");
      repeat ($urandom_range(100, 300)) @(posedge clk);
    end

    $display(
        "%0d of %0d trials wrote the come-up sample after the port down (%0d after a reset, %0d after a stopped clock, %0d on the reference)",
        met, TRIALS, met_by_cause[0], met_by_cause[1], met_reference);
    $display("errors: %0d up in reset, %0d up when stopped, %0d not up, %0d time base",
             kind_errors[ERR_RESET], kind_errors[ERR_STOPPED], kind_errors[ERR_NOT_UP],
             kind_errors[ERR_TIME]);
    if (met_reference < 2 || met - met_reference < 2) begin
      error(ERR_CASE, $sformatf(
            "only %0d trials met the case, %0d of them on the reference", met, met_reference));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
