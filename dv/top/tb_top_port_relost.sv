// A port lost by its sample reset just after the sample that brought it back up, after a stopped
// sample clock, a drift down or a restart mark, at swept sample-clock phases; the large build
// defines GRD_TOP_LARGE first
module tb_top_port_relost;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam int STOP_CYCLES = 2600;
  localparam int SHORT_STOP_CYCLES = 1850;
  localparam int DRIFT_READ_CYCLES = 1550;
  localparam int DRIFT_STOP_CYCLES = 1750;
  localparam int WATCHDOG_READ_CYCLES = 2400;
  localparam int READ_DELAY = 60;
  localparam int NOW_GAP = 2500;
  localparam int LATE_AHEAD = 400;
  localparam int TIC_AHEAD = 3000;
  localparam int PPS_AFTER_TIC = 200;
  localparam int PPS_PULSE = 40;
  localparam int INDEX_SLACK = 4;
  localparam int EVENT_LATENCY = 40;
  localparam real FRAME = 4.0 * CORE_PERIOD;

  typedef enum int {
    WAY_STOPPED,
    WAY_DRIFT,
    WAY_RESTART
  } way_e;

  // A sample clock far above the ingest rate saturates a drop run within about 2 ms
  localparam real FAST_PERIOD = 1.0;
  localparam int SATURATE_CYCLES = 1_600_000;

  int              running_ch    [NP];
  int              probe_ch      [NP];
  int              trials;
  int              restarts;
  int unsigned     way_runs      [ 3] [2];
  int unsigned     way_met       [ 3] [2];
  int unsigned     way_up        [ 3] [2];
  string           trial_tag;
  longint unsigned first_up_edge;
  bit              trial_met;

  function automatic string way_name(way_e way);
    case (way)
      WAY_STOPPED: return "stopped clock";
      WAY_DRIFT: return "drift down";
      default: return "restart mark";
    endcase
  endfunction

  function automatic void trial_fail(string msg);
    fail($sformatf("%s: %s", trial_tag, msg));
  endfunction

  task automatic trial_check(bit ok, string msg);
    if (!ok) trial_fail(msg);
  endtask

  task automatic start_on(int ch, longint unsigned target);
    send(start_words(ch, target & ~64'd3, 0.0), $sformatf("START channel %0d at %0d", ch, target & ~64'd3));
    cmds.running[ch] = 1;
  endtask

  // Core reset alone, the channel plan written again, and one running channel on every port
  task automatic fresh_state();
    bit [31:0] value;
    fe   = new(NP);
    cmds = new(NC);
    for (int q = 0; q < NP; q++) begin
      smp_run[q] = 1;
      smp_rst_req[q] = 1;
    end
    wait_samples(0, 20);
    core_reset(40);
    @(posedge clk);
    for (int p = 0; p < NP; p++) wait_port_up(p);
    setup_ring();
    for (int q = 0; q < NP; q++)
      for (int k = 0; k < 2; k++) begin
        int ch;
        ch = (k == 0) ? running_ch[q] : probe_ch[q];
        write_shadow(ch, cfgs[ch]);
        cmds.shadow[ch] = to_shadow(cfgs[ch]);
      end
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_TIC);
    wr(REG_PPS_WIDTH, PPS_PULSE);
    for (int q = 0; q < NP; q++) wr(port_reg(q, REG_HIST_WINDOW), 1);
    wait_samples(0, 40);
    anchor_ports();
    wait_samples(0, 4);
    for (int q = 0; q < NP; q++) start_on(running_ch[q], anchor_w[0] + 200 + 8 * q);
    wait_samples(0, 700);
    for (int q = 0; q < NP; q++) begin
      rd(ch_reg(running_ch[q], REG_CH_STATE), value);
      check(value[0] == 1, $sformatf(
            "set-up: channel %0d on port %0d CH_STATE 0x%h, expected running", running_ch[q], q, value));
    end
    for (int q = 0; q < NP; q++) wr(port_reg(q, REG_PORT_STATUS), 32'hE);
    wr(REG_IRQ_STATUS, 32'hFFFF);
  endtask

  // Stop port p's sample clock, returning the core cycle of its last edge
  task automatic stop_clock(int p, output longint unsigned last_cycle);
    smp_run[p] = 0;
    #(smp_period[p] * 1.5);
    last_cycle = smp_log[p][smp_edges[p]-1].core_cycle;
  endtask

  // Start port p's clock again at a point of the core frame some cycles after its last edge
  task automatic restart_clock(int p, longint unsigned last_cycle, int cycles, real offset);
    while (cycle < last_cycle + longint'(cycles)) @(posedge clk);
    #(offset * CORE_PERIOD);
    smp_run[p] = 1;
  endtask

  task automatic expect_port(int q, string what);
    bit [31:0] value;
    rd(port_reg(q, REG_PORT_STATUS), value);
    trial_check(value[3:0] == fe.ports[q].status_word(), $sformatf(
                "%s: port %0d PORT_STATUS 0x%h, expected 0x%h", what, q, value[3:0], fe.ports[q].status_word()));
  endtask

  // Port p goes down and comes back up, and its sample reset is asserted at the edge of the
  // come-up sample (edge 1) or of the sample after it (edge 2)
  task automatic come_up_and_lose(int p, way_e way, int loss_edge, real offset, output longint unsigned loss_cycle,
                                  output real phase, output bit [31:0] seq_before);
    longint unsigned last_cycle;
    longint unsigned first_edge;
    bit [31:0] value;
    realtime edge_time;

    if (way == WAY_RESTART) begin
      // The port is the reference, so the drift check cannot take it down before its drop run
      // saturates. The reset follows the first restart that the host sees, while the restart marks
      // of the same round of runs still arrive.
      real nominal;
      bit [31:0] down_before;
      longint unsigned limit;
      nominal = smp_period[p];
      rd(port_reg(p, REG_DOWN_COUNT), down_before);
      gen.fixed_en[p] = 1;
      gen.fixed_i[p] = 4'hA;
      gen.fixed_q[p] = 4'h5;
      smp_period[p] = FAST_PERIOD;
      limit = cycle + SATURATE_CYCLES;
      do rd(port_reg(p, REG_DOWN_COUNT), value); while (value == down_before && cycle < limit);
      check(value != down_before, $sformatf("port %0d not restarted by a drop run in %0d cycles", p, SATURATE_CYCLES));
      first_edge = smp_edges[p];
      smp_rst_req[p] = 0;
      wait (smp_edges[p] > first_edge);
      edge_time = $realtime;
      wait (smp_edges[p] > first_edge + 1);
      loss_cycle = cycle;
      smp_period[p] = nominal;
      gen.fixed_en[p] = 0;
      phase = (edge_time - CORE_PERIOD / 2.0 - FRAME * $floor((edge_time - CORE_PERIOD / 2.0) / FRAME)) / CORE_PERIOD;
      first_up_edge = first_edge;
      fe.ports[p].overflow = 1;
      seq_before = 0;
      return;
    end else if (way == WAY_DRIFT) begin
      // A stop inside the watchdog leaves the port behind T, and a second one takes it past the
      // drift limit while its clock is still stopped
      stop_clock(p, last_cycle);
      restart_clock(p, last_cycle, SHORT_STOP_CYCLES, 0.0);
      wait_samples(p, 100);
      expect_port(p, "after the short stop");
      stop_clock(p, last_cycle);
      while (cycle < last_cycle + DRIFT_READ_CYCLES) @(posedge clk);
      fe.ports[p].go_down(1);
      expect_port(p, "drifted while stopped");
      rd(port_reg(p, REG_HIST_SEQ), seq_before);
      if (loss_edge == 1) smp_rst_req[p] = 0;
      first_edge = smp_edges[p];
      restart_clock(p, last_cycle, DRIFT_STOP_CYCLES, offset);
    end else begin
      stop_clock(p, last_cycle);
      while (cycle < last_cycle + WATCHDOG_READ_CYCLES) @(posedge clk);
      fe.ports[p].go_down();
      expect_port(p, "clock stopped");
      rd(REG_TB_STATUS, value);
      trial_check(value[2:0] == {fe.live(), 2'(fe.active_ref())}, $sformatf(
                  "clock stopped: TB_STATUS 0x%h, expected reference %0d", value, fe.active_ref()));
      rd(port_reg(p, REG_HIST_SEQ), seq_before);
      if (loss_edge == 1) smp_rst_req[p] = 0;
      first_edge = smp_edges[p];
      restart_clock(p, last_cycle, STOP_CYCLES, offset);
    end

    wait (smp_edges[p] > first_edge);
    edge_time = $realtime;
    if (loss_edge == 2) begin
      smp_rst_req[p] = 0;
      wait (smp_edges[p] > first_edge + 1);
    end
    loss_cycle = cycle;
    phase = (edge_time - CORE_PERIOD / 2.0 - FRAME * $floor((edge_time - CORE_PERIOD / 2.0) / FRAME)) / CORE_PERIOD;
    first_up_edge = first_edge;
  endtask

  task automatic trial(int index, int p, way_e way, int loss_edge, real offset);
    bit [31:0] down0[NP];
    bit [31:0] value;
    bit [31:0] tic0;
    bit [31:0] seq_before;
    bit [31:0] seq_after;
    int unsigned delivered;
    bit [1:0] resp;
    longint unsigned loss_cycle;
    longint unsigned now;
    longint unsigned t1;
    longint unsigned t2;
    longint unsigned e1;
    longint unsigned e2;
    longint unsigned tic_index;
    longint unsigned pps_index;
    longint unsigned w[];
    bit port_up[];
    grd_cmd_words_t words;
    cmd_reject_e expected;
    real phase;
    int active;
    int unsigned errors_before;
    string loss_name;
    string outcome;

    errors_before = errors;
    fresh_state();
    for (int q = 0; q < NP; q++) rd(port_reg(q, REG_DOWN_COUNT), down0[q]);
    if (way == WAY_RESTART) loss_name = "loss at the first edge after the restart was read";
    else loss_name = $sformatf("loss at edge %0d", loss_edge);
    trial_tag = $sformatf("trial %0d, p %0d, %s, %s", index, p, way_name(way), loss_name);
    trial_met = 0;

    come_up_and_lose(p, way, loss_edge, offset, loss_cycle, phase, seq_before);
    trial_tag = $sformatf("trial %0d, p %0d, %s, %s, phase %0.2f", index, p, way_name(way), loss_name, phase);
    note($sformatf("%s: port %0d reset asserted at its edge in cycle %0d", trial_tag, p, loss_cycle));

    // The port reads down while its reset is held. It came up in between only if its FIFO
    // delivered a sample before the reset flushed it, which the histogram of one-sample windows
    // counts.
    while (cycle < loss_cycle + READ_DELAY) @(posedge clk);
    check(
        !smp_log[p][first_up_edge].in_reset && smp_log[p][first_up_edge+loss_edge].in_reset &&
          (loss_edge == 1 || !smp_log[p][first_up_edge+1].in_reset),
        $sformatf("testbench: reset edges of port %0d", p));
    rd(port_reg(p, REG_PORT_STATUS), value);
    if (value[0]) trial_met = 1;
    if (way == WAY_RESTART) begin
      delivered = 1;
    end else begin
      rd(port_reg(p, REG_HIST_SEQ), seq_after);
      delivered = seq_after - seq_before;
      trial_check(delivered <= loss_edge, $sformatf(
                  "port %0d counted %0d samples of %0d edges before its reset", p, delivered, loss_edge));
      if (delivered != 0) fe.ports[p].come_up(0);
      trial_tag = $sformatf("%s, %0d delivered", trial_tag, delivered);
    end
    fe.ports[p].go_down();
    trial_check(value[3:0] == fe.ports[p].status_word(), $sformatf(
                "%0d cycles after the reset: port %0d PORT_STATUS 0x%h, expected 0x%h (UP %0d)",
                READ_DELAY,
                p,
                value[3:0],
                fe.ports[p].status_word(),
                fe.ports[p].up
                ));
    wr(REG_IRQ_STATUS, 32'hFFFF);

    // START on the port in reset
    read_tb_now(now);
    words = start_words(probe_ch[p], (now + LATE_AHEAD) & ~64'd3, 0.0);
    w = new[NP];
    port_up = new[NP];
    foreach (w[q]) begin
      w[q] = now;
      port_up[q] = fe.ports[q].up;
    end
    expected = cmds.check(words, w, port_up);
    check(expected == REJ_LATE, $sformatf("testbench: the model gives %s for the START", expected.name()));
    issue_cmd(words, resp);
    cmds.apply(words, expected);
    if (resp == AXI_RESP_OKAY) trial_met = 1;
    trial_check(
        resp == AXI_RESP_SLVERR, $sformatf(
        "START on port %0d at %0d answered %0d, expected %s", p, (now + LATE_AHEAD) & ~64'd3, resp, expected.name()));
    rd(REG_CMD_LAST, value);
    trial_check(value[2:0] == expected && value[14:8] == probe_ch[p], $sformatf(
                "CMD_LAST 0x%h after the START, expected reason %0d for channel %0d", value, expected, probe_ch[p]));

    // The drop runs took T far ahead, so the other ports went down on drift before the loss. They
    // are counted from here, and their channels are started again.
    if (way == WAY_RESTART) begin
      for (int q = 0; q < NP; q++)
      if (q != p) begin
        rd(port_reg(q, REG_DOWN_COUNT), down0[q]);
        wr(port_reg(q, REG_PORT_STATUS), 32'hE);
        cmds.newest_valid[running_ch[q]] = 0;
        start_on(running_ch[q], now + 200 + 8 * q);
      end
      wr(REG_IRQ_STATUS, 32'hFFFF);
    end

    // T follows the active reference that the model gives
    active = fe.active_ref();
    rd(REG_TB_STATUS, value);
    trial_check(value[2:0] == {fe.live(), 2'(active)}, $sformatf(
                "TB_STATUS 0x%h with port %0d in reset, expected reference %0d", value, p, active));
    e1 = smp_edges[active];
    read_tb_now(t1);
    repeat (NOW_GAP) @(posedge clk);
    e2 = smp_edges[active];
    read_tb_now(t2);
    trial_check(t2 - t1 + INDEX_SLACK >= e2 - e1 && t2 - t1 <= e2 - e1 + INDEX_SLACK, $sformatf(
                "TB_NOW %0d then %0d over %0d cycles, while port %0d made %0d edges", t1, t2, NOW_GAP, active, e2 - e1
                ));

    // Tic and PPS ahead of T
    tic_index = (t2 + TIC_AHEAD) & ~64'd3;
    pps_index = tic_index + PPS_AFTER_TIC;
    rd(REG_TIC_COUNT, tic0);
    wr(REG_PPS_NEXT_LO, pps_index[31:0]);
    wr(REG_PPS_NEXT_HI, pps_index[63:32]);
    irq_rise.delete();
    pps_rise.delete();
    pps_fall.delete();
    tic_at(tic_index);
    wr(REG_TB_CTRL, 32'h30);
    wait (smp_edges[active] >= e2 + (pps_index + PPS_PULSE - t2) + 2 * INDEX_SLACK + 8);
    repeat (EVENT_LATENCY) @(posedge clk);
    wr(REG_TB_CTRL, 32'h0);
    rd(REG_TIC_COUNT, value);
    trial_check(value == tic0 + 1, $sformatf(
                "TIC_COUNT %0d, expected %0d for the tic at %0d", value, tic0 + 1, tic_index));
    trial_check(irq_rise.size() == 1, $sformatf("%0d tic interrupts for the tic at %0d", irq_rise.size(), tic_index));
    if (irq_rise.size() == 1) expect_event(active, e2, t2, irq_rise[0], tic_index, "tic");
    trial_check(pps_rise.size() == 1 && pps_fall.size() == 1, $sformatf(
                "%0d PPS rises and %0d falls for the pulse at %0d", pps_rise.size(), pps_fall.size(), pps_index));
    if (pps_rise.size() == 1) expect_event(active, e2, t2, pps_rise[0], pps_index, "PPS rise");
    if (pps_fall.size() == 1) expect_event(active, e2, t2, pps_fall[0], pps_index + PPS_PULSE, "PPS fall");

    // No other port went down, and their channels run on
    for (int q = 0; q < NP; q++) begin
      rd(port_reg(q, REG_DOWN_COUNT), value);
      if (q == p && way == WAY_RESTART)
        trial_check(value[15:0] >= 16'(down0[q] + 2), $sformatf(
                    "port %0d DOWN_COUNT %0d, expected a restart and a reset above %0d", q, value[15:0], down0[q]));
      else
        trial_check(
            value[15:0] == 16'(down0[q] + ((q == p) ? fe.ports[q].down_count : 0)), $sformatf(
            "port %0d DOWN_COUNT %0d, expected %0d", q, value[15:0], down0[q] + ((q == p) ? fe.ports[q].down_count : 0)
            ));
      expect_port(q, "at the end");
      rd(ch_reg(running_ch[q], REG_CH_STATE), value);
      if (q == p)
        trial_check(value[0] == 0 && value[3:1] == STOP_PORT, $sformatf(
                    "channel %0d on port %0d CH_STATE 0x%h, expected stopped with PORT", running_ch[q], q, value));
      else
        trial_check(value[0] == 1 && value[10] == 0, $sformatf(
                    "channel %0d on port %0d CH_STATE 0x%h, expected running", running_ch[q], q, value));
    end
    rd(ch_reg(probe_ch[p], REG_CH_STATE), value);
    trial_check(
        value[0] == 0 && value[9:8] == 0, $sformatf(
        "channel %0d CH_STATE 0x%h after its refused START, expected stopped with nothing queued", probe_ch[p], value));
    rd(REG_IRQ_STATUS, value);
    trial_check(value[IRQ_PORT_DOWN] == 0, $sformatf("IRQ_STATUS 0x%h with PORT_DOWN after the loss", value));

    way_runs[way][p]++;
    if (delivered != 0) way_up[way][p]++;
    if (trial_met) way_met[way][p]++;
    outcome = trial_met ? "port read up or START accepted" : "port read down and START refused";
    note($sformatf("%s: %s, %0d failed checks", trial_tag, outcome, errors - errors_before));
  endtask

  // An event caused by T reaching index, from the edges of the active reference after T was read
  task automatic expect_event(int active, longint unsigned edge_at, longint unsigned t_at, longint unsigned event_cycle,
                              longint unsigned index, string what);
    longint unsigned at_edge;
    longint unsigned lo;
    longint unsigned hi;
    at_edge = edge_at + (index - t_at) - 1;
    lo = smp_log[active][at_edge-INDEX_SLACK].core_cycle;
    hi = smp_log[active][at_edge+INDEX_SLACK].core_cycle + EVENT_LATENCY;
    trial_check(
        event_cycle > lo && event_cycle <= hi, $sformatf(
        "%s for index %0d at cycle %0d, expected in (%0d, %0d] from port %0d", what, index, event_cycle, lo, hi, active
        ));
  endtask

  initial begin
    real start_offset;
    if (!$value$plusargs("TRIALS=%d", trials)) trials = 40;
    if (!$value$plusargs("RESTARTS=%d", restarts)) restarts = 2;
    watchdog_cycles = 300_000 + 70_000 * longint'(trials) + 2_000_000 * longint'(restarts);
    max_errors = 400;
    #1;
    e2e_init(0);
    for (int q = 0; q < NP; q++) begin
      running_ch[q] = q;
      probe_ch[q] = 8 + q;
      cfgs[running_ch[q]].port = q;
      cfgs[probe_ch[q]].port = q;
    end
    start_offset = 4.0 * test_rng.uniform();

    // Trials alternate the reference and port 1, and on port 1 the way it came up. One trial in
    // four resets at the edge of the come-up sample itself, so the reset's flush of the FIFO can
    // discard that sample before it is delivered. The clock's restart moves through the core frame on
    // a golden-ratio sweep from a seeded start. Restart marks come last, on the reference only.
    for (int k = 0; k < trials; k++) begin
      int   p;
      way_e way;
      int   loss_edge;
      real  offset;
      p = k % 2;
      way = (p == 1 && (k / 2) % 2 == 1) ? WAY_DRIFT : WAY_STOPPED;
      loss_edge = ((k / 4) % 4 == 3) ? 1 : 2;
      offset = start_offset + 4.0 * 0.6180339887 * real'(k);
      offset = offset - 4.0 * $floor(offset / 4.0);
      trial(k, p, way, loss_edge, offset);
    end
    for (int k = 0; k < restarts; k++) trial(trials + k, 0, WAY_RESTART, 1, 0.0);

    for (int way = 0; way < 3; way++)
    for (int p = 0; p < 2; p++)
    if (way_runs[way][p] != 0)
      note($sformatf(
           "%s, p %0d: %0d trials, %0d came up before the reset, %0d met the fault",
           way_name(
               way_e'(way)
           ),
           p,
           way_runs[way][p],
           way_up[way][p],
           way_met[way][p]
           ));
    finish_test();
  end
endmodule
