// Sample resets that meet a port's come-up edge; +CASE=<name> picks the case and the large build
// defines GRD_TOP_LARGE first
module tb_top_port_reedge;
  `include "grd_top_harness.svh"

  // The offsets are set by writing the reset pin between edges, beside the harness's own
  // driver, which only changes it at an edge
  // verilator lint_off MULTIDRIVEN

  localparam int STOP_CYCLES = 2700;
  localparam int HOLD_CYCLES = 3000;
  localparam int READ_GAP_CYCLES = 2500;
  localparam int START_AHEAD = 400;
  localparam int SETTLE_SAMPLES = 60;
  localparam int AFTER_RELEASE_CYCLES = 3000;
  localparam bit [47:0] CODE_RATE = 48'h1999_9999_9999;

  string test_case;
  string tag;
  grd_frontend_model fe;
  grd_cmd_model cmds;
  int trials_met = 0;
  int trials_run = 0;
  int brief_up = 0;
  int up_no_down = 0;
  int up_after_down = 0;

  function automatic void trial_fail(string msg);
    fail({tag, ": ", msg});
  endfunction

  function automatic void trial_check(bit ok, string msg);
    if (!ok) trial_fail(msg);
  endfunction

  task automatic wait_until(longint unsigned at);
    while (cycle < at) @(posedge clk);
  endtask

  task automatic port_status(int p, output bit [31:0] value);
    rd(port_reg(p, REG_PORT_STATUS), value);
  endtask

  task automatic down_count(int p, output int unsigned count);
    bit [31:0] value;
    rd(port_reg(p, REG_DOWN_COUNT), value);
    count = value[15:0];
  endtask

  task automatic clear_flags();
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_PORT_STATUS), 32'hE);
    wr(REG_IRQ_STATUS, 32'hFFFF);
  endtask

  // Registers, shadows and models after a core reset
  task automatic setup();
    fe   = new(NP);
    cmds = new(NC);
    for (int p = 0; p < NP; p++) wait_port_up(p);
    for (int p = 0; p < NP; p++) fe.ports[p].come_up(0);
    wr(REG_TB_CTRL, 32'h0);
    for (int p = 0; p < NP; p++) wr(port_reg(p, REG_HIST_WINDOW), 1);
    for (int p = 0; p < NP; p++) begin
      grd_tb_cfg_t c;
      c = default_cfg(p, 0, 1023);
      write_shadow(p, c);
      cmds.shadow[p] = to_shadow(c);
    end
    wait_samples(0, SETTLE_SAMPLES);
    clear_flags();
  endtask

  // Core reset alone and fresh setup, so that every trial starts with each port just aligned to
  // the time base. Each come-up aligns a port to within a sample of the port that T then
  // followed, and alternating come-ups of two ports walk them away from the others, so the
  // ports are only checked for being a few samples apart here.
  task automatic clean_state();
    longint unsigned w[NP];
    bit [31:0] value;
    for (int p = 0; p < NP; p++) begin
      smp_run[p] = 1;
      smp_rst_req[p] = 1;
    end
    core_reset(40);
    @(posedge clk);
    setup();
    smp_pause();
    for (int p = 0; p < NP; p++) begin
      port_status(p, value);
      check(value[0], $sformatf("%s: clean state: port %0d PORT_STATUS 0x%h, not up", tag, p, value));
    end
    read_write_indexes(32'h0, w);
    for (int p = 1; p < NP; p++) begin
      real offset;
      offset = index_offset(0, w[0], p, w[p]);
      check(offset <= 4.0 && offset >= -4.0, $sformatf(
            "%s: clean state: port %0d is %0.2f samples off port 0", tag, p, offset));
    end
    for (int p = 0; p < NP; p++) fe.ports[p].w = w[p];
    smp_resume();
  endtask

  task automatic end_trial(int errors_before, int unsigned rise, bit up_seen = 0);
    string kind;
    trials_run++;
    if (rise != 0) brief_up++;
    if (errors > errors_before) begin
      trials_met++;
      kind = "";
      if (up_seen) begin
        kind = (rise == 0) ? ", up while held with no down counted" : ", up while held after a counted down";
        if (rise == 0) up_no_down++;
        else up_after_down++;
      end
      note($sformatf("%s: FAULT MET, %0d checks failed%s", tag, errors - errors_before, kind));
    end else note($sformatf("%s: passed, the reset added %0d downs", tag, rise));
  endtask

  // START of a stopped channel with a valid shadow on port p, verdict from the command model
  task automatic start_while_held(int p, output bit accepted);
    grd_cmd_words_t words;
    longint unsigned now;
    longint unsigned w[];
    bit port_up[];
    cmd_reject_e expected;
    bit [1:0] resp;
    bit [31:0] late_before;
    bit [31:0] value;
    read_tb_now(now);
    w = new[NP];
    port_up = new[NP];
    foreach (w[q]) begin
      w[q] = now;
      port_up[q] = fe.ports[q].up;
    end
    words = make_cmd(OP_START, p, (now + START_AHEAD) & ~64'd3, 48'h0, CODE_RATE, 48'h0, 48'h0, 64'h0, 64'h0);
    expected = cmds.check(words, w, port_up);
    check(expected == REJ_LATE, $sformatf("%s: testbench: the command model gives %s", tag, expected.name()));
    rd(REG_REJ_COUNT + 16'(4 * (REJ_LATE - 1)), late_before);
    issue_cmd(words, resp);
    cmds.apply(words, expected);
    accepted = resp == AXI_RESP_OKAY;
    trial_check(resp == AXI_RESP_SLVERR, $sformatf(
                "START on port %0d while held answered %0d, expected LATE (port down)", p, resp));
    rd(REG_CMD_LAST, value);
    trial_check(value[2:0] == 3'(expected) && value[14:8] == 7'(p), $sformatf(
                "CMD_LAST 0x%h after the START, expected reason %0d for channel %0d", value, expected, p));
    rd_expect(REG_REJ_COUNT + 16'(4 * (REJ_LATE - 1)), late_before + 1, {tag, ": REJ_COUNT2 (LATE)"});
  endtask

  task automatic stop_channel(int ch);
    bit [1:0] resp;
    issue_cmd(make_cmd(OP_STOP, ch, 0, 48'h0, 48'h0, 48'h0, 48'h0, 64'h0, 64'h0), resp);
    check(resp == AXI_RESP_OKAY, $sformatf("%s: STOP of channel %0d answered %0d", tag, ch, resp));
  endtask

  // While port p is held: T follows the active reference at the sample rate, and a tic fires on it
  task automatic check_time_base(int p);
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned e0;
    longint unsigned e1;
    longint unsigned start_cycle;
    longint unsigned tic_index;
    longint advance;
    real ideal;
    bit follows;
    bit [31:0] tics;
    int r;
    r = fe.active_ref();
    rd_expect(REG_TB_STATUS, {29'h0, 1'b1, 2'(r)}, $sformatf("%s: TB_STATUS while port %0d is held", tag, p), 32'h7);
    rd(REG_TIC_COUNT, tics);
    start_cycle = cycle;
    read_tb_now(t0);
    e0 = smp_edges[r];
    tic_index = (t0 + 100) & ~64'd3;
    tic_at(tic_index);
    wr(REG_TB_CTRL, 32'h10);
    wait_until(start_cycle + READ_GAP_CYCLES);
    read_tb_now(t1);
    e1 = smp_edges[r];
    advance = longint'(t1 - t0);
    ideal = real'(READ_GAP_CYCLES) * CORE_PERIOD / SMP_PERIOD;
    follows = advance >= longint'(e1 - e0) - 1 && advance <= longint'(e1 - e0) + 1;
    follows &= $itor(advance) >= ideal - 2.0 && $itor(advance) <= ideal + 2.0;
    trial_check(follows, $sformatf(
                "TB_NOW %0d -> %0d in %0d cycles, port %0d gave %0d edges, %0.1f expected",
                t0,
                t1,
                READ_GAP_CYCLES,
                r,
                e1 - e0,
                ideal
                ));
    rd_expect(REG_TIC_COUNT, tics + 1, $sformatf("%s: TIC_COUNT after T passed TIC_NEXT %0d", tag, tic_index));
    wr(REG_TB_CTRL, 32'h0);
  endtask

  // F1: port p's clock stopped until the watchdog takes it down, then restarted with its
  // sample reset asserted offset ns after the first restarted edge and held
  task automatic restart_reset_trial(int trial, int p, real offset);
    int unsigned count_before[NP];
    int unsigned count_stopped;
    int unsigned count_held;
    int unsigned count;
    int unsigned rise;
    longint unsigned stop_cycle;
    longint unsigned reset_cycle;
    longint unsigned first_edge;
    longint unsigned release_edge;
    longint unsigned w[NP];
    bit [31:0] value;
    bit [31:0] irq;
    bit up_seen;
    bit accepted;
    int held_ref;
    bit other_down;
    int errors_before;

    tag = $sformatf("restart_reset trial %0d port %0d offset %0.1f ns", trial, p, offset);
    clean_state();
    errors_before = errors;
    for (int q = 0; q < NP; q++) down_count(q, count_before[q]);

    // Stopped clock, taken down by the watchdog
    @(posedge clk);
    smp_run[p] = 0;
    stop_cycle = cycle;
    wait_until(stop_cycle + PORT_WATCHDOG_CYCLES + 300);
    port_status(p, value);
    trial_check(value[0] == 0 && value[2] == 1, $sformatf(
                "PORT_STATUS 0x%h with the clock stopped, expected down", value));
    down_count(p, count_stopped);
    trial_check(count_stopped == count_before[p] + 1, $sformatf(
                "DOWN_COUNT %0d -> %0d for the stopped clock, expected one down", count_before[p], count_stopped));
    fe.ports[p].go_down();
    clear_flags();

    // Restart on a core edge, so that the offset alone places the reset against the core clock
    wait_until(stop_cycle + STOP_CYCLES);
    first_edge = smp_edges[p];
    smp_run[p] = 1;
    wait (smp_edges[p] > first_edge);
    #(offset);
    smp_rst_req[p] = 0;
    smp_rst_n[p] = 1'b0;
    reset_cycle = cycle;

    // Down for as long as the reset is held
    held_ref = fe.active_ref();
    wait_until(reset_cycle + 60);
    check(!smp_log[p][first_edge].in_reset && smp_log[p][first_edge+1].in_reset, {tag, ": testbench: reset edges"});
    port_status(p, value);
    up_seen = value[0];
    trial_check(!value[0], $sformatf("PORT_STATUS 0x%h 60 cycles into the held reset, expected down", value));
    start_while_held(p, accepted);
    check_time_base(p);
    wait_until(reset_cycle + HOLD_CYCLES - 100);
    port_status(p, value);
    up_seen |= value[0];
    trial_check(!value[0], $sformatf(
                "PORT_STATUS 0x%h %0d cycles into the held reset, expected UP 0", value, cycle - reset_cycle));
    down_count(p, count_held);
    rise = count_held - count_stopped;
    rd(REG_IRQ_STATUS, irq);
    other_down = 0;
    for (int q = 0; q < NP; q++)
      if (q != p) begin
        bit [31:0] other;
        port_status(q, other);
        down_count(q, count);
        other_down |= count != count_before[q];
        trial_check(other[0] && other[2] == 0 && count == count_before[q], $sformatf(
                    "port %0d PORT_STATUS 0x%h, DOWN_COUNT %0d -> %0d while port %0d is held",
                    q,
                    other,
                    count_before[q],
                    count,
                    p
                    ));
      end

    // The restarted sample may or may not be written before the reset is seen, so the reset
    // adds one down or none. A port seen up after the restart must have gone down.
    trial_check(rise <= 1, $sformatf(
                "DOWN_COUNT %0d -> %0d while held, at most one down expected", count_stopped, count_held));
    if (up_seen)
      trial_check(
          rise == 1, $sformatf(
          "DOWN_COUNT %0d -> %0d while held, though the port read up after its restart", count_stopped, count_held));
    trial_check(value[2] == (rise != 0), $sformatf(
                "DISCONTINUITY %0d with %0d downs while held (going down sets it)", value[2], rise));
    trial_check(irq[IRQ_PORT_DOWN] == (rise != 0 || other_down), $sformatf(
                "IRQ_PORT_DOWN %0d with %0d downs while held (going down sets it)", irq[IRQ_PORT_DOWN], rise));

    // Released right after an edge; the port comes up re-aligned and goes down no more
    wait_until(reset_cycle + HOLD_CYCLES);
    release_edge   = smp_edges[p];
    smp_rst_req[p] = 1;
    wait_port_up(p, 1000);
    wait_samples(p, SETTLE_SAMPLES);
    smp_pause();
    check(smp_log[p][release_edge].in_reset && !smp_log[p][release_edge+1].in_reset, {tag, ": testbench: release"});
    port_status(p, value);
    trial_check(value[0] && value[3] == 0 && value[2] == (rise != 0), $sformatf(
                "PORT_STATUS 0x%h after the release, expected up, no DRIFT, DISCONTINUITY %0d", value, rise != 0));
    down_count(p, count);
    trial_check(count == count_held, $sformatf("DOWN_COUNT %0d -> %0d over the release", count_held, count));
    read_write_indexes(32'h0, w);
    check_aligned(held_ref, w[held_ref], p, w[p], {tag, ": after the release"});
    fe.ports[p].come_up(w[p]);
    rd_expect(REG_TB_STATUS, {29'h0, 1'b1, 2'(fe.active_ref())}, {tag, ": TB_STATUS after the release"}, 32'h7);
    smp_resume();

    if (accepted) stop_channel(p);
    end_trial(errors_before, rise, up_seen);
  endtask

  // F2: port p held in reset, released for exactly one edge, re-asserted offset ns after it,
  // held for hold cycles, then released for good right after an edge. Without single the
  // reset is held throughout, which shows the checks passing where no edge meets them.
  task automatic one_edge_trial(int trial, int p, real offset, int hold, bit single = 1);
    int unsigned count_before[NP];
    int unsigned count_down;
    int unsigned count_held;
    int unsigned count;
    int unsigned rise;
    longint unsigned mark;
    longint unsigned single_edge;
    longint unsigned reassert_cycle;
    longint unsigned first_edge;
    longint unsigned w[NP];
    bit [31:0] value;
    bit [31:0] irq;
    bit [31:0] seq_before;
    bit [31:0] drops_before;
    int held_ref;
    int errors_before;

    tag = single ? $sformatf("one_edge trial %0d port %0d re-assert %0.1f ns hold %0d", trial, p, offset, hold) :
        $sformatf("one_edge trial %0d port %0d without the single edge, hold %0d", trial, p, hold);
    clean_state();
    errors_before = errors;
    for (int q = 0; q < NP; q++) down_count(q, count_before[q]);
    rd(port_reg(p, REG_DROP_COUNT), drops_before);

    // Held in reset
    smp_rst_req[p] = 0;
    mark = cycle;
    wait_until(mark + 600);
    port_status(p, value);
    trial_check(value[0] == 0 && value[2] == 1, $sformatf(
                "PORT_STATUS 0x%h in reset, expected down with DISCONTINUITY", value));
    down_count(p, count_down);
    trial_check(count_down == count_before[p] + 1, $sformatf(
                "DOWN_COUNT %0d -> %0d for the reset, expected one down", count_before[p], count_down));
    fe.ports[p].go_down();
    held_ref = fe.active_ref();
    clear_flags();

    count_held = count_down;
    rise = 0;
    reassert_cycle = cycle;
    if (single) begin
      // Released for the one edge single_edge
      mark = smp_edges[p];
      wait (smp_edges[p] > mark);
      smp_rst_req[p] = 1;
      single_edge = mark + 2;
      wait (smp_edges[p] > single_edge);
      #(offset);
      smp_rst_req[p] = 0;
      smp_rst_n[p]   = 1'b0;
      reassert_cycle = cycle;

      // Held again: the single edge's sample may have brought the port up for a moment
      wait_until(reassert_cycle + 400);
      check(
          smp_log[p][single_edge-1].in_reset && !smp_log[p][single_edge].in_reset && smp_log[p][single_edge+1].in_reset,
          {tag, ": testbench: single edge"});
      port_status(p, value);
      trial_check(!value[0], $sformatf("PORT_STATUS 0x%h in the second reset, expected UP 0", value));
      down_count(p, count_held);
      rise = count_held - count_down;
      rd(REG_IRQ_STATUS, irq);
      trial_check(rise <= 1 && value[2] == (rise != 0) && irq[IRQ_PORT_DOWN] == (rise != 0), $sformatf(
                  "DOWN_COUNT %0d -> %0d, DISCONTINUITY %0d, IRQ_PORT_DOWN %0d over the single edge",
                  count_down,
                  count_held,
                  value[2],
                  irq[IRQ_PORT_DOWN]
                  ));
    end
    clear_flags();
    rd(port_reg(p, REG_HIST_SEQ), seq_before);

    // Released for good 0.2 ns after an edge, so the next edge is the first after the release
    wait_until(reassert_cycle + longint'(hold));
    mark = smp_edges[p];
    wait (smp_edges[p] > mark);
    #0.2;
    smp_rst_req[p] = 1;
    smp_rst_n[p] = 1'b1;
    first_edge = mark + 1;

    // The first two samples written are those of the first two edges after the release
    for (int n = 1; n <= 2; n++) begin
      wait (smp_edges[p] >= first_edge + longint'(n));
      smp_pause();
      check(smp_log[p][first_edge-1].in_reset && !smp_log[p][first_edge].in_reset, {tag, ": testbench: release edges"});
      rd(port_reg(p, REG_HIST_SEQ), value);
      trial_check(value - seq_before == n, $sformatf(
                  "%0d samples written by the first %0d edges after the final release", value - seq_before, n));
      for (int k = 0; k < HIST_BINS; k++) begin
        int expected;
        bit [31:0] bin;
        expected = (smp_log[p][first_edge+n-1].i == k) + (smp_log[p][first_edge+n-1].q == k);
        rd(port_reg(p, REG_HIST_BIN + 16'(4 * k)), bin);
        trial_check(bin == 32'(expected), $sformatf(
                    "histogram bin %0d reads %0d after edge %0d, its sample gives %0d", k, bin, n, expected));
      end
      port_status(p, value);
      trial_check(value[0] && value[2] == 0, $sformatf(
                  "PORT_STATUS 0x%h after edge %0d of the final release, expected up, no DISCONTINUITY", value, n));
      if (n == 2) begin
        read_write_indexes(32'h0, w);
        check_aligned(held_ref, w[held_ref], p, w[p], {tag, ": two samples after the release"});
      end
      smp_resume();
    end

    // No later restart: no further down, flag or interrupt, every edge's sample written
    wait_until(cycle + AFTER_RELEASE_CYCLES);
    smp_pause();
    port_status(p, value);
    trial_check(value[0] && value[3:1] == 0, $sformatf("PORT_STATUS 0x%h after the final release, expected 0x1", value
                ));
    down_count(p, count);
    trial_check(count == count_held, $sformatf("DOWN_COUNT %0d -> %0d after the final release", count_held, count));
    rd(REG_IRQ_STATUS, irq);
    trial_check(!irq[IRQ_PORT_DOWN] && !irq[IRQ_FIFO_OVERFLOW], $sformatf(
                "IRQ_STATUS 0x%h after the final release, expected no PORT_DOWN or FIFO_OVERFLOW", irq));
    rd(port_reg(p, REG_HIST_SEQ), value);
    trial_check(64'(value - seq_before) == smp_edges[p] - first_edge, $sformatf(
                "%0d samples written over %0d edges", value - seq_before, smp_edges[p] - first_edge));
    rd_expect(port_reg(p, REG_DROP_COUNT), drops_before, {tag, ": DROP_COUNT"});
    for (int q = 0; q < NP; q++)
      if (q != p) begin
        down_count(q, count);
        trial_check(count == count_before[q], $sformatf("port %0d DOWN_COUNT %0d -> %0d", q, count_before[q], count));
      end
    read_write_indexes(32'h0, w);
    check_aligned(held_ref, w[held_ref], p, w[p], {tag, ": after the final release"});
    fe.ports[p].come_up(w[p]);
    rd_expect(REG_TB_STATUS, {29'h0, 1'b1, 2'(fe.active_ref())}, {tag, ": TB_STATUS after the final release"}, 32'h7);
    smp_resume();
    end_trial(errors_before, rise);
  endtask

  // Offsets in steps of 0.25 ns cross the core period ten times over, and later seeds move
  // them by 0.1 ns a seed
  task automatic case_restart_reset();
    real shift;
    int  trial;
    shift = 0.1 * real'((seed - 1) % 5);
    trial = 0;
    for (int k = 0; k < 48; k++)
      for (int i = 0; i < 2; i++) begin
        restart_reset_trial(trial, (i == 0) ? 1 : 0, 0.2 + 0.25 * real'(k) + shift);
        trial++;
      end
  endtask

  task automatic case_one_edge();
    int trial;
    one_edge_trial(0, 1, 0.0, 700, 0);
    one_edge_trial(1, 0, 0.0, 700, 0);
    trial = 2;
    for (int k = 0; k < 5; k++)
      for (int i = 0; i < 2; i++) begin
        one_edge_trial(trial, (i == 0) ? 1 : 0, 0.2 + 0.5 * real'(k), 700 + 150 * int'(test_rng.range(0, 4)));
        trial++;
      end
  endtask

  initial begin
    watchdog_cycles = 1_500_000;
    max_errors = 1000;
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "restart_reset";
    #1;
    for (int p = 0; p < NP; p++) gen.noise_sigma[p] = 4.0;
    tag = "setup";
    bring_up();
    case (test_case)
      "restart_reset": case_restart_reset();
      "one_edge": case_one_edge();
      default: fail({"unknown case ", test_case});
    endcase
    note($sformatf("%s: %0d of %0d trials met a fault", test_case, trials_met, trials_run));
    note($sformatf("%s: the reset after the come-up edge added a down in %0d trials", test_case, brief_up));
    if (test_case == "restart_reset")
      note($sformatf("up while held in %0d trials with no down counted, in %0d after one", up_no_down, up_after_down));
    finish_test();
  end
endmodule
