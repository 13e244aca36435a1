// Reset of each port's sample domain alone in mid-traffic, and a stopped sample clock; the large
// build defines GRD_TOP_LARGE first
module tb_top_port_reset;
  `include "grd_top_harness.svh"

  localparam int LATENCY_SAMPLES = 3;

  longint unsigned anchor_edge[NP];
  longint unsigned anchor_w[NP];
  grd_frontend_model fe;

  // Edge of port p that took index, from the last anchor
  function automatic longint unsigned edge_of(int p, longint unsigned index);
    return anchor_edge[p] + (index - anchor_w[p]);
  endfunction

  // An event caused by T reaching index, while port p is the reference; slack in samples
  task automatic check_follows(int p, longint unsigned event_cycle, longint unsigned index,
                               int slack, string what);
    longint unsigned lo;
    longint unsigned hi;
    lo = smp_log[p][edge_of(p, index - 1 - slack)].core_cycle;
    hi = smp_log[p][edge_of(p, index - 1 + slack)].core_cycle +
         longint'($ceil(LATENCY_SAMPLES * SMP_PERIOD / CORE_PERIOD));
    if (event_cycle <= lo || event_cycle > hi)
      fail($sformatf("%s at cycle %0d, expected in (%0d, %0d]", what, event_cycle, lo, hi));
  endtask

  task automatic anchor();
    longint unsigned w[NP];
    read_write_indexes(32'h30, w);
    for (int p = 1; p < NP; p++) check_aligned(0, w[0], p, w[p], "anchor");
    for (int p = 0; p < NP; p++) begin
      anchor_edge[p] = smp_edges[p];
      anchor_w[p] = w[p];
    end
  endtask

  task automatic check_down(int p, string what);
    bit [31:0] value;
    rd(port_reg(p, REG_PORT_STATUS), value);
    check(value[0] == 0 && value[2] == 1, $sformatf("%s: port %0d status 0x%h while down", what, p, value));
    rd_expect(port_reg(p, REG_DOWN_COUNT), fe.ports[p].down_count, {what, " DOWN_COUNT"}, 32'hFFFF);
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_PORT_DOWN], {what, ": IRQ_PORT_DOWN not set"});
    rd_expect(REG_TB_STATUS, {29'h0, fe.live(), 2'(fe.active_ref())}, {what, " TB_STATUS failover"}, 32'h7);
  endtask

  task automatic check_back(string what);
    longint unsigned w[NP];
    bit [31:0] value;
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_PORT_STATUS), value);
      check(value[0] == 1, $sformatf("%s: port %0d not up", what, p));
    end
    read_write_indexes(32'h30, w);
    for (int p = 0; p < NP; p++) if (!fe.ports[p].up) fe.ports[p].come_up(w[p]);
    rd_expect(REG_TB_STATUS, {29'h0, fe.live(), 2'(fe.active_ref())}, {what, " TB_STATUS back on port 0"}, 32'h7);
    for (int p = 1; p < NP; p++) check_aligned(0, w[0], p, w[p], what);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_PORT_STATUS), 32'h6);
  endtask

  // Port p held in reset across a tic and a PPS pulse, released while held
  task automatic port_reset_case(int p);
    string what;
    longint unsigned tic_index;
    longint unsigned pps_index;
    longint unsigned release_edge;
    bit [31:0] seq_before;
    bit [31:0] tic_before;
    bit [31:0] value;
    int ref_now;
    what = $sformatf("reset of port %0d", p);

    smp_pause();
    anchor();
    rd(REG_TIC_COUNT, tic_before);
    tic_index = (anchor_w[0] + 700) & ~64'd3;
    pps_index = anchor_w[0] + 900;
    wr(REG_TIC_NEXT_LO, tic_index[31:0]);
    wr(REG_TIC_NEXT_HI, tic_index[63:32]);
    wr(REG_PPS_NEXT_LO, pps_index[31:0]);
    wr(REG_PPS_NEXT_HI, pps_index[63:32]);
    irq_rise.delete();
    pps_rise.delete();
    pps_fall.delete();
    smp_resume();

    // Reset in mid-traffic
    wait_samples(p, 300);
    smp_rst_req[p] = 0;
    wait_samples(p, 60);
    fe.ports[p].go_down();
    check_down(p, what);
    wait_samples(0, 1000);

    // Tic and PPS ran on the other port
    ref_now = (p == 0) ? 1 : 0;
    rd_expect(REG_TIC_COUNT, tic_before + 1, {what, ": TIC_COUNT"});
    check(irq_rise.size() == 1, $sformatf("%s: %0d tic interrupts", what, irq_rise.size()));
    if (irq_rise.size() == 1) check_follows(ref_now, irq_rise[0], tic_index, (p == 0) ? 2 : 0, {what, ": tic"});
    check(pps_rise.size() == 1 && pps_fall.size() == 1,
          $sformatf("%s: %0d PPS rises, %0d falls", what, pps_rise.size(), pps_fall.size()));
    if (pps_rise.size() == 1 && pps_fall.size() == 1) begin
      check_follows(ref_now, pps_rise[0], pps_index, (p == 0) ? 2 : 0, {what, ": PPS rise"});
      check_follows(ref_now, pps_fall[0], pps_index + 40, (p == 0) ? 2 : 0, {what, ": PPS fall"});
    end

    // Release while held; the sample of the first edge after the release must be the port's
    // first, and the next one its second
    smp_pause();
    rd(port_reg(p, REG_HIST_SEQ), seq_before);
    smp_rst_req[p] = 1;
    release_edge = smp_edges[p];
    smp_resume();
    for (int n = 1; n <= 2; n++) begin
      wait (smp_edges[p] >= release_edge + n + 1);
      smp_pause();
      check(smp_log[p][release_edge].in_reset && !smp_log[p][release_edge+1].in_reset,
            "testbench: reset release edge");
      rd(port_reg(p, REG_HIST_SEQ), value);
      check(value - seq_before == n, $sformatf("%s: %0d samples counted from the first %0d edges after the release",
                                               what, value - seq_before, n));
      for (int k = 0; k < HIST_BINS; k++) begin
        int expected;
        expected = (smp_log[p][release_edge+n].i == k) + (smp_log[p][release_edge+n].q == k);
        rd_expect(port_reg(p, REG_HIST_BIN + 16'(4 * k)), expected,
                  $sformatf("%s: bin %0d of sample %0d after the release", what, k, n));
      end
      if (n == 1) smp_resume();
    end
    smp_resume();
    wait_samples(p, 40);
    smp_pause();
    rd(port_reg(p, REG_HIST_SEQ), value);
    note($sformatf("%s: %0d of the first %0d samples after the release reached the port", what,
                   value - seq_before, smp_edges[p] - release_edge - 1));
    smp_resume();
    wait_samples(p, 300);
    smp_pause();
    check_back(what);
    smp_resume();
  endtask

  // Sample clock of port p stopped without a reset
  task automatic stopped_clock_case(int p);
    string what;
    longint unsigned last_cycle;
    longint unsigned now0;
    longint unsigned now1;
    what = $sformatf("stopped clock of port %0d", p);
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_PORT_DOWN);
    wait_samples(p, 50);
    irq_rise.delete();
    smp_run[p] = 0;
    last_cycle = smp_log[p][smp_edges[p]-1].core_cycle;
    repeat (2048 + 200) @(posedge clk);
    check(irq_rise.size() == 1, $sformatf("%s: %0d port-down interrupts", what, irq_rise.size()));
    if (irq_rise.size() == 1)
      check(irq_rise[0] >= last_cycle + PORT_WATCHDOG_CYCLES &&
            irq_rise[0] <= last_cycle + PORT_WATCHDOG_CYCLES + 64,
            $sformatf("%s: down at cycle %0d, last edge at %0d", what, irq_rise[0], last_cycle));
    fe.ports[p].go_down();
    check_down(p, what);
    read_tb_now(now0);
    repeat (200) @(posedge clk);
    read_tb_now(now1);
    check(now1 > now0 + 10, $sformatf("%s: time base stuck at %0d", what, now1));
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_TIC);
    smp_run[p] = 1;
    wait_samples(p, 300);
    smp_pause();
    check_back(what);
    smp_resume();
  endtask

  initial begin
    watchdog_cycles = 400_000;
    fe = new(NP);
    #1;
    for (int p = 0; p < NP; p++) gen.noise_sigma[p] = 4.0;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    for (int p = 0; p < NP; p++) fe.ports[p].come_up(0);
    wr(REG_TIC_PERIOD, 32736);
    wr(REG_PPS_WIDTH, 40);
    wr(REG_TB_CTRL, 32'h30);
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_TIC);
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_HIST_WINDOW), 1);
    wait_samples(0, 100);

    for (int p = 0; p < NP; p++) port_reset_case(p);
    for (int p = 0; p < NP; p++) stopped_clock_case(p);

    for (int p = 0; p < NP; p++) rd_expect(port_reg(p, REG_DROP_COUNT), 0, "DROP_COUNT after resets");
    finish_test();
  end
endmodule
