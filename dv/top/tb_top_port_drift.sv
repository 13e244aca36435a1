// Ports whose write index leaves the time base, and a START that waits across a port gap;
// +CASE=<name> picks the case and the large build defines GRD_TOP_LARGE first
module tb_top_port_drift;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam int DRIFTING = 1;
  localparam real FAST_RATIO = 1.06;

  string test_case;
  bit    consuming = 1;

  task automatic consume_rings();
    fork
      while (consuming) begin
        repeat (3000) @(posedge clk);
        if (consuming) ring_consume();
      end
    join_none
  endtask

  // One epoch per integration, so every run has dumps within a few thousand samples
  task automatic short_integrations(int channels[$]);
    foreach (channels[k]) begin
      cfgs[channels[k]].int_epochs = 1;
      write_shadow(channels[k], cfgs[channels[k]]);
      cmds.shadow[channels[k]] = to_shadow(cfgs[channels[k]]);
    end
  endtask

  task automatic start_on(int ch, longint unsigned target);
    send(start_words(ch, target & ~64'd3, 0.0), $sformatf("START channel %0d at %0d", ch, target & ~64'd3));
    cmds.running[ch] = 1;
  endtask

  task automatic check_channel(int ch, bit running, int unsigned reason, bit overrun, string what);
    bit [31:0] value;
    rd(ch_reg(ch, REG_CH_STATE), value);
    if (running) check(value[0] == 1 && value[10] == 0, $sformatf("%s: channel %0d CH_STATE 0x%h, expected running", what,
                                                              ch, value));
    else
      check(value[0] == 0 && value[3:1] == reason && value[10] == overrun,
            $sformatf("%s: channel %0d CH_STATE 0x%h, expected stopped with reason %0d and OVERRUN %0d", what, ch,
                      value, reason, overrun));
  endtask

  task automatic wait_down_count(int p, int unsigned count, int max_cycles);
    bit [31:0] value;
    longint unsigned limit;
    limit = cycle + longint'(max_cycles);
    do begin
      repeat (40) @(posedge clk);
      rd(port_reg(p, REG_DOWN_COUNT), value);
      if (cycle > limit) begin
        fail($sformatf("port %0d DOWN_COUNT still %0d, waiting for %0d", p, value, count));
        return;
      end
    end while (value[15:0] < count);
  endtask

  task automatic finish_records(string what);
    longint unsigned now;
    longint unsigned w_end[NP];
    read_tb_now(now);
    repeat (3000) @(posedge clk);
    consuming = 0;
    ring_consume();
    smp_pause();
    run_models_in_order(w_end);
    smp_resume();
    for (int ch = 0; ch < NC; ch++) begin
      compare_channel(ch, 256 * ((now >> 8) - 3));
      check_invariants(ch);
    end
    note($sformatf("%s: %0d dump records checked", what, ring_records));
  endtask

  // Port 1 runs 6% fast with two channels on it and two on port 0, no tic. It goes down on
  // drift each time it leads T by more than 256 samples, its channels stop with PORT, and it
  // comes back re-aligned. A channel started after one such return runs until the next.
  task automatic case_fast();
    int on_drifting[$] = '{1, 5};
    int on_ref[$] = '{0, 2};
    longint unsigned base;
    longint unsigned now;
    bit [31:0] value;
    int unsigned downs;

    e2e_init(0);
    short_integrations({on_drifting, on_ref});
    anchor_ports();
    base = anchor_w[0];
    smp_period[DRIFTING] = smp_period[DRIFTING] / FAST_RATIO;
    foreach (on_drifting[k]) start_on(on_drifting[k], base + 600 + 40 * k);
    foreach (on_ref[k]) start_on(on_ref[k], base + 700 + 40 * k);
    consume_rings();

    // Long enough for a lead of three blocks without the drift rule
    wait_index(base + 16_000);
    smp_pause();
    check_port_model(32'h0, "after 16,000 samples");
    downs = fe.ports[DRIFTING].down_count;
    note($sformatf("port %0d went down %0d times, W %0d against T %0d", DRIFTING, downs, fe.ports[DRIFTING].w,
                   fe.time_now()));
    check(downs >= 3, $sformatf("testbench: the model has %0d drift downs of port %0d", downs, DRIFTING));
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_PORT_DOWN] == 1 && value[IRQ_OVERRUN] == 0,
          $sformatf("IRQ_STATUS 0x%h, expected PORT_DOWN and no OVERRUN", value));
    foreach (on_drifting[k]) check_channel(on_drifting[k], 0, STOP_PORT, 0, "after the first drift");
    foreach (on_ref[k]) check_channel(on_ref[k], 1, 0, 0, "after the first drift");
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_PORT_STATUS), 32'hE);
    for (int p = 0; p < NP; p++) begin
      fe.ports[p].discontinuity = 0;
      fe.ports[p].drift = 0;
      fe.ports[p].overflow = 0;
    end
    wr(REG_IRQ_STATUS, 32'hFFFF);
    smp_resume();

    // A restart just after the next return, then the down that ends it
    wait_down_count(DRIFTING, downs + 1, 200_000);
    wait_port_up(DRIFTING);
    wait_samples(DRIFTING, 4);
    smp_pause();
    check_port_model(32'h0, "just after a return");
    read_tb_now(now);
    start_on(on_drifting[0], now + 400);
    smp_resume();
    wait_down_count(DRIFTING, downs + 2, 200_000);
    wait_samples(0, 300);
    smp_pause();
    check_port_model(32'h0, "after the restarted run");
    check_channel(on_drifting[0], 0, STOP_PORT, 0, "after the restarted run");
    check_channel(on_drifting[1], 0, STOP_PORT, 0, "after the restarted run");
    foreach (on_ref[k]) check_channel(on_ref[k], 1, 0, 0, "after the restarted run");
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_OVERRUN] == 0, $sformatf("IRQ_STATUS 0x%h with OVERRUN", value));
    smp_resume();
    finish_records("fast port");
  endtask

  // A START on port 1 about 600 samples ahead, then port 1's sample reset held until T is 900
  // to 1,000 samples past the START. The port comes up past the target, inside the four blocks
  // that still hold the target's old samples, so the START's pass overruns. A second START
  // above the index at which the port came up runs normally. A second gap then brings the port
  // up 40 to 100 samples past a target in the same block.
  task automatic gap_round(int below, int above, longint unsigned target, longint unsigned target_above,
                           longint unsigned release_at, string what);
    longint unsigned up_at;
    bit [31:0] value;
    target &= ~64'd3;
    target_above &= ~64'd3;
    start_on(below, target);
    start_on(above, target_above);
    smp_rst_req[DRIFTING] = 0;
    wait_index(release_at);
    smp_rst_req[DRIFTING] = 1;
    wait_port_up(DRIFTING);
    wait_samples(0, 3000);

    smp_pause();
    check_port_model(32'h0, what);
    up_at = fe.ports[DRIFTING].up_index[$];
    note($sformatf("%s: START at %0d, port %0d up at %0d, START at %0d", what, target, DRIFTING, up_at,
                   target_above));
    check(target < up_at && up_at < 256 * ((target >> 8) + 4) && up_at <= target_above,
          $sformatf("testbench: %s: port up at %0d for targets %0d and %0d", what, up_at, target, target_above));
    check_channel(below, 0, STOP_OVERRUN, 1, {what, ", START below the return"});
    check_channel(above, 1, 0, 0, {what, ", START above the return"});
    check_channel(0, 1, 0, 0, {what, ", port 0"});
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_OVERRUN] == 1 && value[IRQ_PORT_DOWN] == 1,
          $sformatf("%s: IRQ_STATUS 0x%h, expected OVERRUN and PORT_DOWN", what, value));
    wr(REG_IRQ_STATUS, 32'hFFFF);
    smp_resume();
  endtask

  task automatic case_gap();
    longint unsigned issue;
    longint unsigned block_start;

    e2e_init(0);
    short_integrations('{0, 1, 3, 5, 7});
    anchor_ports();
    start_on(0, anchor_w[0] + 600);
    consume_rings();
    wait_samples(0, 2000);

    read_tb_now(issue);
    gap_round(1, 3, issue + 600, issue + 1600, issue + 900 + 64'(test_rng.range(0, 100)), "first gap");
    read_tb_now(issue);
    block_start = (issue + 600) & ~64'hFF;
    gap_round(5, 7, block_start + 16, block_start + 512, block_start + 16 + 64'(test_rng.range(40, 100)),
              "gap inside the target's block");
    finish_records("port gaps");
    foreach (runners[ch])
      if (ch == 1 || ch == 5)
        check(runners[ch].stop_reasons.size() == 1 && runners[ch].stop_reasons[0] == STOP_OVERRUN,
              $sformatf("testbench: the model does not overrun channel %0d's START below the return", ch));
  endtask

  // Port 1 runs at 178 to 244 MHz for 800 to 970 edges, then at its rate again. Its FIFO
  // overflows and the drops go in as erased samples, which take it more than a block ahead of T,
  // so the drift check takes it down and it comes back re-aligned. A channel started on it
  // afterwards runs without overrun.
  task automatic case_burst();
    int on_burst = 1;
    int on_ref = 0;
    real rate;
    int edges;
    real nominal;
    longint unsigned e0;
    longint unsigned e1;
    longint unsigned e2;
    longint unsigned w[NP];
    longint unsigned w_after[NP];
    longint unsigned target;
    bit [31:0] seq0;
    bit [31:0] seq1;
    bit [31:0] drop0;
    bit [31:0] drop1;
    bit [31:0] down1;
    bit [31:0] value;

    e2e_init(0);
    short_integrations('{on_burst, on_ref});
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_HIST_WINDOW), 1);
    anchor_ports();
    start_on(on_ref, anchor_w[0] + 600);
    consume_rings();
    wait_samples(0, 500);

    smp_pause();
    feed_in_order();
    e0 = smp_edges[DRIFTING];
    rd(port_reg(DRIFTING, REG_HIST_SEQ), seq0);
    rd(port_reg(DRIFTING, REG_DROP_COUNT), drop0);
    rd_expect(port_reg(DRIFTING, REG_DOWN_COUNT), 0, "port 1 DOWN_COUNT before the burst", 32'hFFFF);
    smp_resume();

    // The burst
    rate = 1.0e6 * real'(test_rng.range(178, 244));
    edges = int'(test_rng.range(800, 970));
    nominal = smp_period[DRIFTING];
    wait_samples(DRIFTING, 50);
    smp_period[DRIFTING] = 1.0e9 / rate;
    wait_samples(DRIFTING, edges);
    smp_period[DRIFTING] = nominal;
    wait_samples(0, 1500);

    smp_pause();
    e1 = smp_edges[DRIFTING];
    rd(port_reg(DRIFTING, REG_HIST_SEQ), seq1);
    rd(port_reg(DRIFTING, REG_DROP_COUNT), drop1);
    rd(port_reg(DRIFTING, REG_DOWN_COUNT), down1);
    note($sformatf("%0d edges at %0.1f MHz: %0d real samples and %0d drops over %0d edges, %0d downs", edges,
                   rate * 1.0e-6, seq1 - seq0, drop1 - drop0, e1 - e0, down1[15:0]));
    check(64'(seq1 - seq0) + 64'(drop1 - drop0) == e1 - e0,
          $sformatf("port 1: %0d real samples and %0d drops over %0d edges", seq1 - seq0, drop1 - drop0, e1 - e0));
    check(drop1 - drop0 > 100, $sformatf("testbench: only %0d drops in the burst", drop1 - drop0));
    check(down1[15:0] >= 1, "port 1 not taken down by the burst");
    rd_expect(port_reg(DRIFTING, REG_PORT_STATUS), 32'hF, "port 1 PORT_STATUS after the burst", 32'hF);
    for (int p = 0; p < NP; p++)
      if (p != DRIFTING) begin
        rd_expect(port_reg(p, REG_PORT_STATUS), 32'h1, $sformatf("port %0d PORT_STATUS after the burst", p), 32'hF);
        rd_expect(port_reg(p, REG_DOWN_COUNT), 0, $sformatf("port %0d DOWN_COUNT after the burst", p), 32'hFFFF);
        rd_expect(port_reg(p, REG_DROP_COUNT), 0, $sformatf("port %0d DROP_COUNT after the burst", p));
      end
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_FIFO_OVERFLOW] && value[IRQ_PORT_DOWN] && !value[IRQ_OVERRUN],
          $sformatf("IRQ_STATUS 0x%h after the burst, expected FIFO_OVERFLOW and PORT_DOWN", value));
    read_write_indexes(32'h0, w);
    note($sformatf("after the burst: W %0d on port 1 against T %0d", w[DRIFTING], w[0]));
    check(w[DRIFTING] <= w[0] + 256 && w[0] <= w[DRIFTING] + 256,
          $sformatf("port 1 at %0d is more than a block from T %0d", w[DRIFTING], w[0]));

    // The model follows port 1 from here, and the other ports through the burst
    fed_edge[DRIFTING] = smp_edges[DRIFTING];
    fe.ports[DRIFTING].up = 0;
    feed_in_order();
    fe.ports[DRIFTING].come_up(w[DRIFTING]);
    for (int p = 0; p < NP; p++)
      if (p != DRIFTING)
        check(w[p] == fe.ports[p].w, $sformatf("port %0d W %0d after the burst, the model has %0d", p, w[p],
                                               fe.ports[p].w));
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_PORT_STATUS), 32'hE);
    wr(REG_IRQ_STATUS, 32'hFFFF);
    target = ((w[DRIFTING] > w[0]) ? w[DRIFTING] : w[0]) + 600;
    start_on(on_burst, target);
    smp_resume();

    // A run of several dumps at the last re-alignment
    wait_samples(0, 5000);
    smp_pause();
    e2 = smp_edges[DRIFTING];
    check_channel(on_burst, 1, 0, 0, "after the burst");
    check_channel(on_ref, 1, 0, 0, "after the burst");
    rd_expect(port_reg(DRIFTING, REG_PORT_STATUS), 32'h1, "port 1 PORT_STATUS after the run", 32'hF);
    rd_expect(port_reg(DRIFTING, REG_DOWN_COUNT), down1, "port 1 DOWN_COUNT after the run", 32'hFFFF);
    rd(REG_IRQ_STATUS, value);
    check(!value[IRQ_OVERRUN] && !value[IRQ_PORT_DOWN], $sformatf("IRQ_STATUS 0x%h after the run", value));
    read_write_indexes(32'h0, w_after);
    check(w_after[DRIFTING] - w[DRIFTING] == e2 - e1,
          $sformatf("port 1 W advanced %0d over %0d edges after the burst", w_after[DRIFTING] - w[DRIFTING], e2 - e1));
    smp_resume();
    finish_records("burst");
  endtask

  initial begin
    watchdog_cycles = 900_000;
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "fast";
    #1;
    case (test_case)
      "fast": case_fast();
      "gap": case_gap();
      "burst": case_burst();
      default: fail({"unknown case ", test_case});
    endcase
    finish_test();
  end
endmodule
