// A port lost by its sample reset on the sample that brought it up, or on the next one, with the
// reference and another port in turn; the large build defines GRD_TOP_LARGE first
module tb_top_port_lost;
  `include "grd_top_harness.svh"

  localparam int HOLD_EDGES = 24;
  localparam int SLOTS = 4;
  localparam int STATUS_DELAY = 60;
  localparam int NOW_GAP = 2500;
  localparam int START_AHEAD = 400;
  localparam int TIC_AHEAD = 3000;
  localparam int PPS_AHEAD = 1000;
  localparam int PPS_LENGTH = 500;
  localparam int CODE_LEN = 1023;
  localparam bit [31:0] TB_RUN = 32'h30;
  localparam bit [31:0] TB_PPS = 32'h20;
`ifdef GRD_TOP_LARGE
  localparam int DEFAULT_PHASES = 10;
`else
  localparam int DEFAULT_PHASES = 12;
`endif

  grd_frontend_model fe;
  grd_cmd_model      cmds;
  grd_tb_cfg_t       cfgs   [NC];
  int                phases;
  int                trials;

  // Trials run and trials that met the fault, by port 0 or 1 and by variant
  int unsigned       ran    [ 2] [2];
  int unsigned       met    [ 2] [2];

  // Channel q runs on port q, channel NP + q stays stopped with a valid shadow on port q
  function automatic int running_channel(int q);
    return q;
  endfunction

  function automatic int spare_channel(int q);
    return NP + q;
  endfunction

  function automatic grd_cmd_words_t start_cmd(int ch, longint unsigned target);
    return make_cmd(
        OP_START,
        ch,
        target & ~64'd3,
        48'(test_rng.next64()) >> 4,
        48'h2000_0000_0000 + (48'(ch) << 36),
        48'h0,
        48'(test_rng.next64()),
        64'h0,
        64'h0
    );
  endfunction

  task automatic start_running(int ch);
    longint unsigned now;
    bit [1:0] resp;
    read_tb_now(now);
    issue_cmd(start_cmd(ch, now + START_AHEAD), resp);
    check(resp == AXI_RESP_OKAY, $sformatf("START of channel %0d at %0d answered %0d", ch, now + START_AHEAD, resp));
  endtask

  task automatic read_state(int ch, output bit [31:0] value);
    rd(ch_reg(ch, REG_CH_STATE), value);
  endtask

  // Edge of port p at which its reset takes effect: the request is taken at the next edge
  task automatic next_edge(int p, output longint unsigned edge_index);
    longint unsigned start;
    start = smp_edges[p];
    wait (smp_edges[p] > start);
    edge_index = smp_edges[p];
  endtask

  // Place of an instant on the grid of core clock edges, modulo the ingest slots
  function automatic real grid_phase(real t);
    real position;
    position = (t - CORE_PERIOD / 2.0) / CORE_PERIOD;
    return position - real'(SLOTS) * $floor(position / real'(SLOTS));
  endfunction

  task automatic park_pps();
    wr(REG_PPS_NEXT_LO, 32'hFFFF_0000);
    wr(REG_PPS_NEXT_HI, 32'h1);
  endtask

  // Every port up and aligned, channel q running on port q, no status left over
  task automatic settle(string what);
    bit [31:0] value;
    bit restarted;
    restarted = 0;
    for (int q = 0; q < NP; q++) wait_port_up(q);
    for (int q = 0; q < NP; q++) begin
      read_state(running_channel(q), value);
      if (!value[0]) begin
        start_running(running_channel(q));
        restarted = 1;
      end
    end
    if (restarted) wait_samples(0, START_AHEAD + 300);
    for (int q = 0; q < NP; q++) begin
      read_state(running_channel(q), value);
      check(value[0] == 1, $sformatf(
            "%s: channel %0d CH_STATE 0x%h, not running before the trial", what, running_channel(q), value));
      wr(port_reg(q, REG_PORT_STATUS), 32'hE);
      rd_expect(port_reg(q, REG_PORT_STATUS), 32'h1, $sformatf("%s: port %0d PORT_STATUS before the trial", what, q),
                32'hF);
      fe.ports[q].up = 1;
      fe.ports[q].discontinuity = 0;
      fe.ports[q].drift = 0;
    end
    rd_expect(REG_TB_STATUS, 32'h4, {what, ": TB_STATUS before the trial"}, 32'h7);
    wr(REG_IRQ_STATUS, 32'hFFFF);
  endtask

  task automatic trial(int n, int p, bit next_edge_variant, real target_phase);
    string what;
    longint unsigned edge_index;
    longint unsigned release_edge;
    longint unsigned loss_edge;
    real shift;
    real phase;
    realtime come_up_time;
    bit [31:0] value;
    bit [31:0] down_before[NP];
    bit [31:0] rej_before;
    bit [31:0] accept_before;
    bit [31:0] tic_before;
    bit [1:0] resp;
    bit fault;
    longint unsigned now;
    longint unsigned now0;
    longint unsigned now1;
    longint unsigned edges0[2];
    longint unsigned edges1[2];
    longint unsigned tic_index;
    longint unsigned pps_index;
    longint unsigned w[];
    bit port_up[];
    grd_cmd_words_t words;
    cmd_reject_e expected;
    int reference;
    int unsigned pps_rises;
    int unsigned pps_falls;
    int unsigned errors_before;
    bit [15:0] downs;

    settle($sformatf("trial %0d", n));
    errors_before = errors;
    for (int q = 0; q < NP; q++) rd(port_reg(q, REG_DOWN_COUNT), down_before[q]);

    // Port p down by its sample reset
    smp_rst_req[p] = 0;
    next_edge(p, edge_index);
    fe.ports[p].go_down();
    repeat (HOLD_EDGES) next_edge(p, edge_index);

    // One longer period while the samples are discarded places the come-up edge at the trial's
    // phase, counted in core cycles modulo the four ingest slots
    come_up_time = $realtime + real'(HOLD_EDGES + 3) * SMP_PERIOD;
    shift = target_phase - grid_phase(come_up_time);
    if (shift < 0.0) shift += real'(SLOTS);
    shift *= CORE_PERIOD;
    smp_period[p] = SMP_PERIOD + shift;
    next_edge(p, edge_index);
    smp_period[p] = SMP_PERIOD;
    repeat (HOLD_EDGES) next_edge(p, edge_index);

    // Release right after an edge, then the reset again right after the come-up edge or the next
    smp_rst_req[p] = 1;
    next_edge(p, release_edge);
    if (next_edge_variant) next_edge(p, edge_index);
    smp_rst_req[p] = 0;
    next_edge(p, loss_edge);
    phase = grid_phase(smp_log[p][release_edge].t + 0.01);
    what = $sformatf(
        "trial %0d (port %0d, %s edge, come-up edge at %0.2f core cycles of %0d)",
        n,
        p,
        next_edge_variant ? "next" : "same",
        phase,
        SLOTS
    );
    fe.ports[p].go_down();

    // Status, a START on the lost port, the time base
    repeat (STATUS_DELAY) @(posedge clk);
    check(
        smp_log[p][release_edge-1].in_reset && !smp_log[p][release_edge].in_reset &&
          !smp_log[p][loss_edge-1].in_reset && smp_log[p][loss_edge].in_reset &&
          loss_edge == release_edge + 1 + 64'(next_edge_variant),
        {"testbench: ", what, ": reset edges"});
    rd(port_reg(p, REG_PORT_STATUS), value);
    fault = value[0];
    check(value[0] == 0 && value[2] == 1, $sformatf(
          "%s: PORT_STATUS 0x%h while held in reset, expected UP 0", what, value));
    rd(REG_REJ_COUNT + 16'(4 * (REJ_LATE - 1)), rej_before);
    rd(REG_ACCEPT_COUNT, accept_before);
    read_tb_now(now);
    w = new[NP];
    port_up = new[NP];
    for (int q = 0; q < NP; q++) begin
      w[q] = now;
      port_up[q] = fe.ports[q].up;
    end
    words = start_cmd(spare_channel(p), now + START_AHEAD);
    cmds.reset();
    cmds.shadow[spare_channel(p)] = to_shadow(cfgs[spare_channel(p)]);
    expected = cmds.check(words, w, port_up);
    check(expected == REJ_LATE, $sformatf("testbench: %s: the model gives %s for the START", what, expected.name()));
    issue_cmd(words, resp);
    if (resp == AXI_RESP_OKAY) fault = 1;
    check(resp == AXI_RESP_SLVERR, $sformatf(
          "%s: START of channel %0d at %0d on the lost port answered %0d", what, spare_channel(p), words[2], resp));
    rd_expect(REG_CMD_LAST, {17'h0, 7'(spare_channel(p)), 5'h0, 3'(expected)}, {what, ": CMD_LAST after the START"},
              32'h7F07);
    rd_expect(REG_REJ_COUNT + 16'(4 * (REJ_LATE - 1)), rej_before + 1, {what, ": LATE count after the START"});
    rd_expect(REG_ACCEPT_COUNT, accept_before, {what, ": ACCEPT_COUNT after the START"});
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_CMD_REJECT] == 1, $sformatf("%s: IRQ_STATUS 0x%h without CMD_REJECT", what, value));

    reference = fe.active_ref();
    rd_expect(REG_TB_STATUS, {29'h0, fe.live(), 2'(reference)}, {what, ": TB_STATUS"}, 32'h7);
    edges0[0] = smp_edges[reference];
    read_tb_now(now0);
    edges0[1] = smp_edges[reference];
    repeat (NOW_GAP) @(posedge clk);
    edges1[0] = smp_edges[reference];
    read_tb_now(now1);
    edges1[1] = smp_edges[reference];
    note($sformatf(
         "%s: TB_NOW %0d then %0d, %0d to %0d edges of port %0d between the reads",
         what,
         now0,
         now1,
         edges1[0] - edges0[1],
         edges1[1] - edges0[0],
         reference
         ));
    if (now1 - now0 + 2 < edges1[0] - edges0[1] || now1 - now0 > edges1[1] - edges0[0] + 2) fault = 1;
    check(now1 - now0 + 2 >= edges1[0] - edges0[1] && now1 - now0 <= edges1[1] - edges0[0] + 2, $sformatf(
          "%s: TB_NOW advanced %0d over %0d core cycles, port %0d gave %0d to %0d samples",
          what,
          longint'(now1 - now0),
          NOW_GAP,
          reference,
          edges1[0] - edges0[1],
          edges1[1] - edges0[0]
          ));

    // Tic and PPS on the time base that is left
    wr(REG_IRQ_STATUS, 32'hFFFF);
    tic_index = (now1 + TIC_AHEAD) & ~64'd3;
    pps_index = now1 + PPS_AHEAD;
    wr(REG_PPS_NEXT_LO, pps_index[31:0]);
    wr(REG_PPS_NEXT_HI, pps_index[63:32]);
    pps_rises = pps_rise.size();
    pps_falls = pps_fall.size();
    wr(REG_TB_CTRL, TB_PPS);
    rd(REG_TIC_COUNT, tic_before);
    tic_at(tic_index);
    wr(REG_TB_CTRL, TB_RUN);
    wait_tic_count(tic_before + 1, (TIC_AHEAD + 400) * 13);
    rd(REG_TIC_COUNT, value);
    if (value != tic_before + 1) fault = 1;
    check(value == tic_before + 1, $sformatf(
          "%s: TIC_COUNT %0d, expected %0d for the tic at %0d", what, value, tic_before + 1, tic_index));
    check(pps_rise.size() == pps_rises + 1 && pps_fall.size() == pps_falls + 1, $sformatf(
          "%s: %0d PPS rises and %0d falls for the pulse at %0d",
          what,
          pps_rise.size() - pps_rises,
          pps_fall.size() - pps_falls,
          pps_index
          ));
    wr(REG_TB_CTRL, TB_PPS);

    // Nothing else went down, and the lost port still reads down
    for (int q = 0; q < NP; q++) begin
      rd(port_reg(q, REG_PORT_STATUS), value);
      if (q == p) begin
        check(value[0] == 0, $sformatf("%s: PORT_STATUS 0x%h at the tic, expected UP 0", what, value));
        continue;
      end
      if (value[3:0] != 4'h1) fault = 1;
      check(value[3:0] == 4'h1, $sformatf(
            "%s: port %0d PORT_STATUS 0x%h, expected up with no DRIFT or DISCONTINUITY", what, q, value));
      rd_expect(port_reg(q, REG_DOWN_COUNT), down_before[q], $sformatf("%s: port %0d DOWN_COUNT", what, q), 32'hFFFF);
      read_state(running_channel(q), value);
      check(value[0] == 1, $sformatf(
            "%s: channel %0d on port %0d CH_STATE 0x%h, expected running", what, running_channel(q), q, value));
    end
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_PORT_DOWN] == 0, $sformatf(
          "%s: IRQ_STATUS 0x%h with PORT_DOWN while only port %0d was held", what, value, p));
    read_state(running_channel(p), value);
    check(value[0] == 0 && value[3:1] == STOP_PORT, $sformatf(
          "%s: channel %0d on the lost port CH_STATE 0x%h, expected stopped with PORT", what, running_channel(p), value
          ));
    read_state(spare_channel(p), value);
    check(value[0] == 0, $sformatf(
          "%s: channel %0d CH_STATE 0x%h, expected stopped after the refused START", what, spare_channel(p), value));
    rd(port_reg(p, REG_DOWN_COUNT), value);
    downs = value[15:0] - down_before[p][15:0];
    check(downs == 1 || downs == 2, $sformatf(
          "%s: DOWN_COUNT of the lost port went from %0d to %0d", what, down_before[p][15:0], value[15:0]));

    ran[p>0][next_edge_variant]++;
    if (fault) met[p>0][next_edge_variant]++;
    note($sformatf(
         "%s: %0d downs, %s",
         what,
         downs,
         (errors == errors_before) ? "as specified" : $sformatf(
             "%0d checks failed%s", errors - errors_before, fault ? ", the fault was met" : ""
         )
         ));

    // Back to a clean state: no pulse left pending, the port up again and the spare channel stopped
    park_pps();
    smp_rst_req[p] = 1;
    wait_port_up(p);
    fe.ports[p].up = 1;
    issue_cmd(make_cmd(OP_STOP, spare_channel(p), 0, 0, 0, 0, 0, 0, 0), resp);
    check(resp == AXI_RESP_OKAY, $sformatf("%s: STOP of channel %0d answered %0d", what, spare_channel(p), resp));
    wait_samples(0, 300);
  endtask

  initial begin
    bit code[];
    real phase_start;
    if (!$value$plusargs("PHASES=%d", phases)) phases = DEFAULT_PHASES;
    trials = 4 * phases;
    watchdog_cycles = 300_000 + 64'(trials) * 60_000;
    max_errors = 200;
    fe = new(NP);
    cmds = new(NC);
    #1;
    for (int q = 0; q < NP; q++) gen.noise_sigma[q] = 3.0;
    bring_up();
    for (int q = 0; q < NP; q++) wait_port_up(q);
    wr(REG_TIC_PERIOD, 32736);
    wr(REG_PPS_WIDTH, PPS_LENGTH);
    park_pps();
    wr(REG_TB_CTRL, TB_PPS);
    code = new[CODE_LEN];
    foreach (code[k]) code[k] = test_rng.chance(50);
    load_code(0, code, null);
    for (int q = 0; q < NP; q++) begin
      cfgs[running_channel(q)] = default_cfg(q, 0, CODE_LEN);
      cfgs[spare_channel(q)]   = default_cfg(q, 0, CODE_LEN);
      write_shadow(running_channel(q), cfgs[running_channel(q)]);
      write_shadow(spare_channel(q), cfgs[spare_channel(q)]);
    end
    for (int q = 0; q < NP; q++) start_running(running_channel(q));
    wait_samples(0, START_AHEAD + 300);

    // Every pair of port and variant at each phase, in even steps from a seeded start
    phase_start = test_rng.uniform();
    for (int n = 0; n < trials; n++) begin
      trial(n, n % 2, (n / 2) % 2, real'(SLOTS) * (phase_start + real'(n / 4)) / real'(phases));
    end

    note($sformatf(
         "fault met in %0d of %0d trials (port 0 same edge %0d/%0d, next edge %0d/%0d; port 1 same edge %0d/%0d, next edge %0d/%0d)",
         met[0][0] + met[0][1] + met[1][0] + met[1][1],
         trials,
         met[0][0],
         ran[0][0],
         met[0][1],
         ran[0][1],
         met[1][0],
         ran[1][0],
         met[1][1],
         ran[1][1]
         ));
    finish_test();
  end
endmodule
