// Array mode through the design review's cases, with forced pairing errors and drops; the large
// build defines GRD_TOP_LARGE first
`ifndef REVIEW_BEAMS
`ifndef REVIEW_RETURN
`ifndef REVIEW_EDGES
`define REVIEW_EVENTS
`endif
`endif
`endif

module tb_top_array_review;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_top_array.svh"

  localparam int CHANNELS = 2 * NP;
  localparam bit [31:0] PORT_DC = 32'h0000_0031;
  localparam int LATENCY_SAMPLES = 3;
  localparam int VICTIM = NP - 1;
  localparam bit [11:0] ARR_RESET_ZERO[13] = '{ARR_STATUS, ARR_FLAGS, ARR_DOWNS, ARR_PAIR_ERRORS, ARR_REFUSED, ARR_ARM,
                                              ARR_SNAP_INDEX_LO, ARR_SNAP_INDEX_HI, ARR_SNAP_SEQ, ARR_SNAP_POWER,
                                              ARR_SNAP_POWER_EXP, ARR_COV_WINDOW, ARR_COV_SEQ};

  string case_name;
  int active = CHANNELS;
  // Element reset alone in the sn1 case; a failover of the count moves it by a sample
  int reset_victim = NP - 1;
  longint unsigned event_edge;
  int unsigned downs;
  int unsigned pair_errors;

  // Element drop range for the model rounds, in element 0's edges
  longint unsigned drop_first = '1;
  longint unsigned drop_last = 0;

  // Beam writes into the sample buffer, per port
  longint unsigned beam_writes[NP];
  initial foreach (beam_writes[p]) beam_writes[p] = 0;
  always @(posedge clk)
    if (rst_n && dut.u_gnss.u_frontend.u_sbuf.i_wr_valid && int'(dut.u_gnss.u_frontend.u_sbuf.i_wr_port) < NP)
      beam_writes[dut.u_gnss.u_frontend.u_sbuf.i_wr_port]++;

  // The victim element's write side: entry, valid and ready
  `define VICTIM_PORT dut.u_gnss.u_frontend.u_ingest.g_port[VICTIM].g_present.u_port

  task automatic review_scene();
    real azimuth[8] = '{10.0, 80.0, 150.0, 220.0, 290.0, 330.0, 45.0, 200.0};
    real elevation[8] = '{70.0, 40.0, 55.0, 25.0, 60.0, 35.0, 80.0, 50.0};
    for (int s = 0; s < 8; s++) begin
      grd_array_src src;
      src = agen.add_sat_dir(s, 256 + 97 * s, 50.0, -2500.0 + 1100.0 * s, azimuth[s], elevation[s]);
      sats[s] = src.sat;
      sat_rho[s] = 0.15 + 0.04 * s;
      sats[s].chip_rate = sat_rho[s] * GRD_FS_NOMINAL * (1.0 + PPM * 1.0e-6);
      load_code(s, sats[s].code, image);
    end
    void'(agen.add_noise_jammer(20.0, 120.0, 20.0));
    agen.random_mismatch(1.0, 10.0);
    agen.set_loading(4.5, 1.0);
  endtask

  task automatic review_init();
    bring_up();
    review_scene();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    setup_ring();
    array_channels(CHANNELS);
    for (int p = 0; p < NP; p++) begin
      wr(port_reg(p, REG_PORT_CTRL), PORT_DC);
      fe.ports[p].set_port_ctrl(PORT_DC);
    end
    wr(REG_IRQ_ENABLE, 32'hFFFF);
    downs = 0;
    pair_errors = 0;
  endtask

  // Checks
  task automatic check_irq(int bit_index, bit expected, string what);
    bit [31:0] value;
    rd(REG_IRQ_STATUS, value);
    check(value[bit_index] == expected, $sformatf("%s: IRQ_STATUS bit %0d is %0d (0x%h)", what, bit_index,
                                                  value[bit_index], value));
  endtask

  task automatic check_ports(bit up, string what);
    bit [31:0] value;
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_PORT_STATUS), value);
      check(value[0] == up, $sformatf("%s: port %0d status 0x%h", what, p, value));
    end
  endtask

  task automatic check_array(bit up, bit unpaired, string what);
    bit is_up;
    bit is_unpaired;
    bit [3:0] armed;
    array_status(is_up, is_unpaired, armed);
    check(is_up == up && is_unpaired == unpaired,
          $sformatf("%s: ARRAY_STATUS UP %0d UNPAIRED %0d, expected %0d and %0d", what, is_up, is_unpaired, up,
                    unpaired));
  endtask

  task automatic check_counts(string what);
    rd_expect(REG_ARRAY + 16'(ARR_DOWNS), downs, {what, " ARRAY_DOWNS"});
    rd_expect(REG_ARRAY + 16'(ARR_PAIR_ERRORS), pair_errors, {what, " PAIR_ERRORS"});
  endtask

  task automatic check_stopped(string what);
    bit [31:0] value;
    for (int ch = 0; ch < active; ch++) begin
      rd(ch_reg(ch, REG_CH_STATE), value);
      check(value[0] == 0 && value[3:1] == STOP_PORT, $sformatf("%s: channel %0d CH_STATE 0x%h", what, ch, value));
    end
  endtask

  task automatic check_running(string what);
    bit [31:0] value;
    for (int ch = 0; ch < active; ch++) begin
      rd(ch_reg(ch, REG_CH_STATE), value);
      check(value[0] == 1, $sformatf("%s: channel %0d CH_STATE 0x%h, expected running", what, ch, value));
    end
  endtask

  // Channels; with one_sat every channel takes satellite 0 with one carrier phase
  bit one_sat = 0;
  task automatic start_all(longint unsigned target, string what);
    bit [47:0] carr_phase;
    carr_phase = 48'(test_rng.next64());
    for (int ch = 0; ch < active; ch++) begin
      grd_cmd_words_t words;
      words = start_words(ch, target, 0.0);
      if (one_sat) begin
        bit [63:0] code;
        bit [47:0] code_rate;
        code = code_phase_at(0, cfgs[ch].port, target, 0.0);
        code_rate = rate_word(sat_rho[0]);
        words = make_cmd(OP_START, ch, target,
                         48'(longint'(sats[0].carr_freq / (GRD_FS_NOMINAL * (1.0 + PPM * 1.0e-6)) * 281474976710656.0)),
                         code_rate, 48'(code_rate * cfgs[ch].boc_ratio), carr_phase, code,
                         {16'(cfgs[ch].boc_ratio * code[63:48]), 48'h0});
      end
      send(words, $sformatf("%s: START of channel %0d", what, ch));
      cmds.running[ch] = 1;
    end
  endtask

  task automatic settle_runs(longint unsigned settle);
    for (int ch = 0; ch < active; ch++) begin
      run_settle[ch].push_back(settle);
      cmds.running[ch] = 0;
    end
  endtask

  task automatic stop_all(string what);
    longint unsigned now;
    read_tb_now(now);
    for (int ch = 0; ch < active; ch++) begin
      send(make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0), $sformatf("%s: STOP of channel %0d", what, ch));
      runners[ch].stop_valid = 1;
      runners[ch].stop_block = (now >> 8) + 1;
      cmds.running[ch] = 0;
    end
    settle_runs(256 * ((now >> 8) - 3));
    wait_samples(0, 1200);
  endtask

  // Rounds of every edge from round_edge up to last, with the victim's drops erased
  function automatic void feed_review(longint unsigned last);
    bit [3:0] code_i[];
    bit [3:0] code_q[];
    bit dropped[];
    smp_t beams[ARR_MAX];
    code_i = new[NP];
    code_q = new[NP];
    dropped = new[NP];
    for (longint unsigned e = round_edge; e < last; e++) begin
      for (int k = 0; k < NP; k++) begin
        code_i[k] = smp_log[k][e].i;
        code_q[k] = smp_log[k][e].q;
        dropped[k] = (k == VICTIM) && e >= drop_first && e <= drop_last;
      end
      afe.round(round_index, code_i, code_q, dropped, round_first, beams);
      round_index++;
      round_first = 0;
    end
    if (last > round_edge) round_edge = last;
    for (int p = 0; p < NP; p++) if (last > fed_edge[p]) fed_edge[p] = last;
  endfunction

  task automatic run_review_models(longint unsigned last = 0);
    feed_review((last != 0) ? last : smp_edges[0]);
    for (int ch = 0; ch < NC; ch++) begin
      if (runners[ch].cmds.size() == 0) continue;
      runners[ch].run(fe.ports, (fe.ports[cfgs[ch].port].w >> 8) - 1);
    end
  endtask

  task automatic compare_all(string what);
    ring_consume();
    for (int ch = 0; ch < active; ch++) begin
      compare_array_channel(ch, 0);
      check(got[ch].size() >= 2, $sformatf("%s: channel %0d has %0d records", what, ch, got[ch].size()));
    end
  endtask

  // Channels on every beam from the anchor, identity beams against the model
  task automatic beam_segment(string what, int samples = 6000);
    longint unsigned now;
    smp_resume();
    read_tb_now(now);
    start_all((now + 1500) & ~64'd3, what);
    wait_samples(0, samples);
    stop_all(what);
    smp_pause();
    run_review_models();
    compare_all(what);
    smp_resume();
  endtask

  task automatic enable(string what);
    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    wait_samples(0, 300);
    check_ports(1, {what, " up"});
    anchor_array(what);
  endtask

  // Index of element 0's edge e while the count runs on from the anchor
  function automatic longint unsigned index_of(longint unsigned e);
    return round_index + (e - round_edge);
  endfunction

  function automatic longint unsigned edge_of(longint unsigned index);
    return round_edge + (index - round_index);
  endfunction

  // A tic or PPS edge follows the count: it comes after the sample before its index is captured,
  // within the time base's latency
  int follow_slack = 0;
  task automatic check_follows(longint unsigned event_cycle, longint unsigned index, string what);
    longint unsigned lo;
    longint unsigned hi;
    lo = smp_log[0][edge_of(index - 1 - longint'(follow_slack))].core_cycle;
    hi = smp_log[0][edge_of(index - 1 + longint'(follow_slack))].core_cycle +
         longint'($ceil(LATENCY_SAMPLES * SMP_PERIOD / CORE_PERIOD));
    if (event_cycle <= lo || event_cycle > hi)
      fail($sformatf("%s at cycle %0d, expected in (%0d, %0d]", what, event_cycle, lo, hi));
  endtask

  // Tic and PPS around an index; the tic interrupt only, so that irq rises are tics
  task automatic arm_tic_pps(longint unsigned tic_index, longint unsigned pps_index);
    tic_at(tic_index);
    wr(REG_PPS_NEXT_LO, pps_index[31:0]);
    wr(REG_PPS_NEXT_HI, pps_index[63:32]);
    wr(REG_PPS_WIDTH, 40);
    wr(REG_TB_CTRL, 32'h30);
    irq_rise.delete();
    pps_rise.delete();
    pps_fall.delete();
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_TIC);
  endtask

  task automatic check_tic_pps(longint unsigned tic_index, longint unsigned pps_index, bit [31:0] tic_before,
                               string what);
    rd_expect(REG_TIC_COUNT, tic_before + 1, {what, ": TIC_COUNT"});
    check(irq_rise.size() == 1, $sformatf("%s: %0d tic interrupts", what, irq_rise.size()));
    if (irq_rise.size() == 1) check_follows(irq_rise[0], tic_index, {what, ": tic"});
    check(pps_rise.size() == 1 && pps_fall.size() == 1,
          $sformatf("%s: %0d PPS rises, %0d falls", what, pps_rise.size(), pps_fall.size()));
    if (pps_rise.size() == 1 && pps_fall.size() == 1) begin
      check_follows(pps_rise[0], pps_index, {what, ": PPS rise"});
      check_follows(pps_fall[0], pps_index + 40, {what, ": PPS fall"});
    end
    wr(REG_TB_CTRL, 32'h0);
    wr(REG_IRQ_ENABLE, 32'hFFFF);
  endtask


  fe_entry_t forced_entry;

  // One entry of the victim written with its tag one behind
  task automatic force_tag_behind();
    @(negedge smp_clk[VICTIM]);
    #1;
    forced_entry = `VICTIM_PORT.wr_entry;
    forced_entry.tag = forced_entry.tag - 1'b1;
    force `VICTIM_PORT.wr_entry = forced_entry;
    @(negedge smp_clk[VICTIM]);
    release `VICTIM_PORT.wr_entry;
  endtask

`ifdef REVIEW_EVENTS
  // A pairing error: one entry of the victim with its tag one behind, under traffic, with a tic
  // and a PPS edge close after it
  task automatic pairing_case();
    longint unsigned now_before;
    longint unsigned old_index;
    longint unsigned old_edge;
    longint unsigned force_edge;
    longint unsigned tic_index;
    longint unsigned pps_index;
    bit [31:0] tic_before;
    bit [31:0] value;
    bit [31:0] down_before[NP];
    enable("pairing: up");
    beam_segment("pairing: first up");
    for (int p = 0; p < NP; p++) rd(port_reg(p, REG_DOWN_COUNT), down_before[p]);

    // Channels running, then the forced tag
    read_tb_now(now_before);
    start_all((now_before + 1200) & ~64'd3, "pairing");
    wait_samples(0, 3000);
    wr(REG_IRQ_STATUS, 32'hFFFF);
    smp_pause();
    old_index = round_index;
    old_edge = round_edge;
    force_edge = smp_edges[0] + 200;
    tic_index = (index_of(force_edge) + 7) & ~64'd3;
    pps_index = index_of(force_edge) + 3;
    rd(REG_TIC_COUNT, tic_before);
    arm_tic_pps(tic_index, pps_index);
    read_tb_now(now_before);
    event_edge = smp_edges[0];
    smp_resume();
    wait (smp_edges[VICTIM] >= force_edge);
    force_tag_behind();
    pair_errors++;
    downs++;
    wait_samples(0, 600);
    wr(REG_IRQ_ENABLE, 32'hFFFF);
    check_irq(IRQ_ARRAY_DOWN, 1, "pairing error");
    check_irq(IRQ_PORT_DOWN, 1, "pairing error");
    check_counts("pairing error");
    arr_rd(ARR_FLAGS, value);
    check(value[9] == 1'b1, $sformatf("pairing error: ARRAY_FLAGS 0x%h without PAIR_ERROR", value));
    check_stopped("pairing error");
    for (int p = 0; p < NP; p++)
      rd_expect(port_reg(p, REG_DOWN_COUNT), down_before[p] + 1, $sformatf("pairing error: DOWN_COUNT %0d", p));
    check_array(1, 0, "after the pairing error");
    check_ports(1, "after the pairing error");
    wait (smp_edges[0] >= edge_of(pps_index + 100));
    check_tic_pps(tic_index, pps_index, tic_before, "pairing error");

    // Dumps before the error against the model, then the index on return: element 0 lost no
    // sample, so the count ran on one per edge
    smp_pause();
    run_review_models(event_edge);
    settle_runs((now_before & ~64'hFF) - 256);
    compare_all("before the pairing error");
    smp_resume();
    anchor_array("after the pairing error");
    check(round_index == old_index + (round_edge - old_edge),
          $sformatf("pairing error: index %0d on return, the count of element 0 gives %0d", round_index,
                    old_index + (round_edge - old_edge)));
    beam_segment("after the pairing error");
  endtask
`endif

`ifdef REVIEW_EVENTS
  // The victim's write side drops a run of samples as at a full FIFO, with the array up and channels
  // running: those rounds are erased in every beam
  task automatic overflow_case();
    localparam int DROPS = 6;
    longint unsigned now;
    longint unsigned start_edge;
    bit [31:0] drops_before;
    bit [31:0] value;
    enable("overflow: up");
    smp_resume();
    rd(port_reg(VICTIM, REG_DROP_COUNT), drops_before);
    read_tb_now(now);
    start_all((now + 1200) & ~64'd3, "overflow");
    wait_samples(0, 2500);
    wr(REG_IRQ_STATUS, 32'hFFFF);
    @(negedge smp_clk[VICTIM]);
    #1;
    start_edge = smp_edges[VICTIM] - 1;
    force `VICTIM_PORT.wr_valid = 1'b0;
    force `VICTIM_PORT.wr_ready = 1'b0;
    repeat (DROPS) @(negedge smp_clk[VICTIM]);
    release `VICTIM_PORT.wr_valid;
    release `VICTIM_PORT.wr_ready;
    // The write side writes each sample at the edge that captures it, so the samples of the edges
    // with valid and ready held low are dropped
    drop_first = start_edge + 1;
    drop_last = start_edge + longint'(DROPS);
    note($sformatf("overflow: samples of edges %0d to %0d dropped on element %0d", drop_first, drop_last, VICTIM));
    wait_samples(0, 600);
    rd_expect(port_reg(VICTIM, REG_DROP_COUNT), drops_before + DROPS, "overflow: DROP_COUNT");
    rd(port_reg(VICTIM, REG_PORT_STATUS), value);
    check(value[1] == 1'b1, $sformatf("overflow: PORT_STATUS 0x%h without OVERFLOW", value));
    check_irq(IRQ_FIFO_OVERFLOW, 1, "overflow");
    check_irq(IRQ_ARRAY_DOWN, 0, "overflow");
    check_irq(IRQ_PORT_DOWN, 0, "overflow");
    check_counts("overflow");
    check_array(1, 0, "overflow");
    check_ports(1, "overflow");
    check_running("overflow");
    wait_samples(0, 4000);
    stop_all("overflow");
    smp_pause();
    run_review_models();
    compare_all("overflow");
    for (int j = 0; j < NP; j++) begin
      int erased;
      erased = 0;
      // The lanes below a come-up index in its word are erased by the come-up, not by the drops
      foreach (fe.ports[j].written[n]) begin
        bit fill;
        fill = 0;
        foreach (fe.ports[j].up_index[u])
          if (fe.ports[j].written[n].index < fe.ports[j].up_index[u] &&
              fe.ports[j].written[n].index >= (fe.ports[j].up_index[u] & ~64'(WORD_SAMPLES - 1)))
            fill = 1;
        if (!fill) erased += int'(fe.ports[j].written[n].sample.erased);
      end
      check(erased == DROPS, $sformatf("overflow: the model erased %0d samples of beam %0d", erased, j));
    end
    smp_resume();
  endtask
`endif

  // A read and a write presented in the first core cycle after the sample reset's release edge
  task automatic first_cycle_after_smp(bit [NP-1:0] which, bit [31:0] scratch, string what);
    longint unsigned present_cycle;
    bit ar_done;
    bit aw_done;
    bit w_done;
    bit r_done;
    bit b_done;
    longint unsigned ar_cycle;
    longint unsigned aw_cycle;
    int first;
    host_lock();
    for (int p = 0; p < NP; p++) if (which[p]) smp_rst_req[p] = 1;
    // The domain leaves reset at the first edge that samples the reset high
    wait ((smp_rst_n & which) == which);
    for (int p = NP - 1; p >= 0; p--) if (which[p]) first = p;
    @(posedge smp_clk[first]);
    @(posedge clk);
    present_cycle = cycle;
    s_araddr <= REG_ARRAY + 16'(ARR_DOWNS);
    s_arvalid <= 1'b1;
    s_awaddr <= REG_SCRATCH;
    s_awvalid <= 1'b1;
    s_wdata <= scratch;
    s_wstrb <= 4'hF;
    s_wvalid <= 1'b1;
    s_rready <= 1'b1;
    s_bready <= 1'b1;
    ar_done = 0;
    aw_done = 0;
    w_done = 0;
    r_done = 0;
    b_done = 0;
    while (!(ar_done && aw_done && w_done && r_done && b_done) && cycle < present_cycle + 50) begin
      @(posedge clk);
      if (!ar_done && s_arready) begin
        ar_done = 1;
        ar_cycle = cycle;
        s_arvalid <= 1'b0;
      end
      if (!aw_done && s_awready) begin
        aw_done = 1;
        aw_cycle = cycle;
        s_awvalid <= 1'b0;
      end
      if (!w_done && s_wready) begin
        w_done = 1;
        s_wvalid <= 1'b0;
      end
      if (!r_done && s_rvalid) begin
        r_done = 1;
        check(s_rresp == AXI_RESP_OKAY, $sformatf("%s: first-cycle read answered %0d", what, s_rresp));
        s_rready <= 1'b0;
      end
      if (!b_done && s_bvalid) begin
        b_done = 1;
        check(s_bresp == AXI_RESP_OKAY, $sformatf("%s: first-cycle write answered %0d", what, s_bresp));
        s_bready <= 1'b0;
      end
    end
    s_arvalid <= 1'b0;
    s_awvalid <= 1'b0;
    s_wvalid <= 1'b0;
    check(ar_done && aw_done && w_done && r_done && b_done, $sformatf("%s: first-cycle access not completed", what));
    if (ar_done && aw_done)
      check(ar_cycle == present_cycle + 1 && aw_cycle == present_cycle + 1,
            $sformatf("%s: first-cycle access taken %0d (AR) and %0d (AW) cycles after the release", what,
                      ar_cycle - present_cycle, aw_cycle - present_cycle));
    @(posedge clk);
    host_unlock();
    rd_expect(REG_SCRATCH, scratch, {what, ": SCRATCH written in the first cycle"});
  endtask

  function automatic bit [NP-1:0] all_elements();
    return '1;
  endfunction

`ifdef REVIEW_EVENTS
  // One element's sample domain reset alone under traffic: the array stays down and unpaired, no
  // beam is written and every write index holds while T goes on; then every element together
  task automatic sn1_case();
    longint unsigned now_before;
    longint unsigned now;
    longint unsigned t_down;
    longint unsigned t_down_edge;
    longint unsigned old_index;
    longint unsigned old_edge;
    longint unsigned reset_edge;
    longint unsigned tic_index;
    longint unsigned pps_index;
    longint unsigned writes[NP];
    bit [SMP_IDX_W-1:0] w_hold[NP];
    bit [31:0] tic_before;
    bit [31:0] value;
    bit [31:0] down_before[NP];
    string what;
    what = $sformatf("element %0d reset alone", reset_victim);
    note(what);
    enable("sn1: up");
    beam_segment("sn1: first up");
    for (int p = 0; p < NP; p++) rd(port_reg(p, REG_DOWN_COUNT), down_before[p]);

    read_tb_now(now_before);
    start_all((now_before + 1200) & ~64'd3, what);
    wait_samples(0, 3000);
    wr(REG_IRQ_STATUS, 32'hFFFF);
    smp_pause();
    old_index = round_index;
    old_edge = round_edge;
    reset_edge = smp_edges[0] + 100;
    tic_index = (index_of(reset_edge) + 800) & ~64'd3;
    pps_index = index_of(reset_edge) + 1000;
    rd(REG_TIC_COUNT, tic_before);
    arm_tic_pps(tic_index, pps_index);
    read_tb_now(now_before);
    event_edge = smp_edges[0];
    smp_resume();
    wait (smp_edges[0] >= reset_edge);
    smp_rst_req[reset_victim] = 0;
    wait_samples(0, 200);

    // Down: nothing written from here on, while T counts element 0
    check_array(0, 0, {what, ", in reset"});
    check_ports(0, {what, ", in reset"});
    check_irq(IRQ_ARRAY_DOWN, 1, {what, ", in reset"});
    rd(REG_TB_STATUS, value);
    check(value[2:0] == {1'b1, 2'((reset_victim == 0) ? 1 : 0)},
          $sformatf("%s: TB_STATUS 0x%h, expected the counting element live", what, value));
    foreach (writes[p]) writes[p] = beam_writes[p];
    foreach (w_hold[p]) w_hold[p] = dut.u_gnss.u_frontend.u_sbuf.o_wr_index[p];
    read_tb_now(t_down);
    t_down_edge = smp_edges[0];
    wait (smp_edges[0] >= edge_of(pps_index + 100));
    first_cycle_after_smp(NP'(1) << reset_victim, 32'h5A5A_0001, {what, ", release"});
    wait_samples(0, 300);
    downs += 2;
    check_array(0, 1, {what, ", released"});
    check_stopped(what);
    check_counts(what);
    check_ports(0, {what, ", released"});
    for (int p = 0; p < NP; p++)
      rd_expect(port_reg(p, REG_DOWN_COUNT), down_before[p] + 1, $sformatf("%s: DOWN_COUNT %0d", what, p));
    check_tic_pps(tic_index, pps_index, tic_before, what);
    wait_samples(0, 1500);
    check_array(0, 1, {what, ", later"});
    for (int p = 0; p < NP; p++) begin
      check(beam_writes[p] == writes[p], $sformatf("%s: %0d beam samples written to port %0d while down", what,
                                                   beam_writes[p] - writes[p], p));
      check(dut.u_gnss.u_frontend.u_sbuf.o_wr_index[p] == w_hold[p],
            $sformatf("%s: write index of port %0d moved from %0d to %0d while down", what, p, w_hold[p],
                      dut.u_gnss.u_frontend.u_sbuf.o_wr_index[p]));
    end
    // T counts element 0 one per edge; a read takes a few samples' time at most
    read_tb_now(now);
    check(now + 8 >= t_down + (smp_edges[0] - t_down_edge) && now <= t_down + (smp_edges[0] - t_down_edge) + 8,
          $sformatf("%s: T went from %0d to %0d over %0d edges of element 0 while down", what, t_down, now,
                    smp_edges[0] - t_down_edge));
    smp_pause();
    run_review_models(event_edge);
    settle_runs((now_before & ~64'hFF) - 256);
    compare_all(what);
    smp_resume();

    // Every element together: back up at the count's index, beams equal their elements
    for (int p = 0; p < NP; p++) smp_rst_req[p] = 0;
    wait_samples(0, 60);
    first_cycle_after_smp(all_elements(), 32'h5A5A_0002, "every element reset, release");
    wait_array_up();
    wait_samples(0, 200);
    check_array(1, 0, "every element reset");
    check_ports(1, "every element reset");
    anchor_array("every element reset");
    begin
      longint unsigned counted;
      counted = 0;
      // Edges at which some element was out of reset, less the restart mark of the release.
      // Up to two entries are flushed uncounted at each reset of the counting element, and each
      // failover can move the count by one.
      for (longint unsigned e = old_edge; e < round_edge; e++) begin
        bit all_in_reset;
        all_in_reset = 1;
        for (int k = 0; k < NP; k++) if (!smp_log[k][e].in_reset) all_in_reset = 0;
        if (!all_in_reset) counted++;
      end
      counted--;
      if (reset_victim == 0)
        check(round_index <= old_index + counted + 2 && round_index + 4 >= old_index + counted,
              $sformatf("every element reset: index %0d on return, the count gives %0d, -4 to +2 for the failovers",
                        round_index, old_index + counted));
      else
        check(round_index <= old_index + counted && round_index + 2 >= old_index + counted,
              $sformatf("every element reset: index %0d on return, the count of element 0 gives %0d less 0 to 2",
                        round_index, old_index + counted));
      note($sformatf("every element reset: index %0d on return, %0d by the count", round_index, old_index + counted));
    end
    beam_segment("every element reset");
  endtask
`endif


  // Channels of one satellite on every beam, one START, measured at a tic: every record shares the
  // tic's index and the phases are equal across beams, and every beam's dumps match the model,
  // which writes every beam of an edge at one index
  localparam bit [31:0] MEAS_BASE = 32'h9000_0000;
  localparam int MEAS_LOG2 = 12;

  task automatic snapshot_round(int number, string what);
    longint unsigned now;
    longint unsigned target;
    longint unsigned k_tic;
    bit [31:0] seq_before;
    bit [31:0] lo;
    bit [31:0] hi;
    grd_meas_rec recs[$];
    smp_resume();
    read_tb_now(now);
    target = (now + 1200) & ~64'd3;
    k_tic = (target + 1500) & ~64'd3;
    arr_rd(ARR_SNAP_SEQ, seq_before);
    tic_at(k_tic);
    wr(REG_TB_CTRL, 32'h10);
    start_all(target, what);
    wait_index(k_tic + 4000);
    wr(REG_TB_CTRL, 32'h0);
    meas_got.delete();
    meas_ring_consume();
    foreach (meas_got[n]) if (meas_got[n].ch != 127) recs.push_back(meas_got[n]);
    check(recs.size() == active, $sformatf("%s: %0d snapshot records at the tic, expected %0d", what, recs.size(),
                                           active));
    foreach (recs[n]) begin
      check(recs[n].tic == k_tic, $sformatf("%s: channel %0d snapshot at index %0d, the tic at %0d", what,
                                            recs[n].ch, recs[n].tic, k_tic));
      if (n > 0)
        check(recs[n].code_phase == recs[0].code_phase && recs[n].carr_phase == recs[0].carr_phase &&
              recs[n].carr_cycles == recs[0].carr_cycles && recs[n].epoch == recs[0].epoch,
              $sformatf("%s: channel %0d code phase 0x%h carrier 0x%h %0d epoch %0d, channel %0d 0x%h 0x%h %0d %0d",
                        what, recs[n].ch, recs[n].code_phase, recs[n].carr_phase, recs[n].carr_cycles,
                        recs[n].epoch, recs[0].ch, recs[0].code_phase, recs[0].carr_phase, recs[0].carr_cycles,
                        recs[0].epoch));
    end
    arr_rd(ARR_SNAP_INDEX_LO, lo);
    arr_rd(ARR_SNAP_INDEX_HI, hi);
    check({hi, lo} == k_tic, $sformatf("%s: SNAP_INDEX %0d, the tic at %0d", what, {hi, lo}, k_tic));
    rd_expect(REG_ARRAY + 16'(ARR_SNAP_SEQ), seq_before + 1, {what, ": SNAP_SEQ"});
    for (int j = 0; j < NP; j++)
      for (int k = 0; k < NP; k++)
        rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_SNAP_W + 12'(4 * k))), (j == k) ? 32'h4000 : 32'h0,
                  $sformatf("%s: SNAP_W %0d %0d of identity beams", what, j, k));
    stop_all(what);
    smp_pause();
    run_review_models();
    compare_all(what);
    smp_resume();
  endtask

`ifdef REVIEW_BEAMS
  task automatic snapshot_case();
    active = NP;
    one_sat = 1;
    for (int ch = 0; ch < NP; ch++) begin
      cfgs[ch] = default_cfg(ch, 0, sats[0].len);
      cfgs[ch].shift = 3;
      write_shadow(ch, cfgs[ch]);
      cmds.shadow[ch] = to_shadow(cfgs[ch]);
    end
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    enable("snapshot: up");
    snapshot_round(0, "snapshot, first up");

    // Down and up by a pairing error
    force_tag_behind();
    pair_errors++;
    downs++;
    wait_samples(0, 400);
    check_counts("snapshot, pairing error");
    check_array(1, 0, "snapshot, after the pairing error");
    anchor_array("snapshot, after the pairing error");
    snapshot_round(1, "snapshot, after the pairing error");

    // Down and up by every element reset together, EN set
    for (int p = 0; p < NP; p++) smp_rst_req[p] = 0;
    wait_samples(0, 60);
    for (int p = 0; p < NP; p++) smp_rst_req[p] = 1;
    wait_samples(0, 4);
    downs++;
    wait_array_up();
    wait_samples(0, 300);
    check_counts("snapshot, every element reset");
    anchor_array("snapshot, every element reset");
    snapshot_round(2, "snapshot, every element reset");

    // Disable and enable
    arr_wr(ARR_CTRL, 32'h80);
    wait_samples(0, 400);
    check_array(0, 0, "snapshot, disabled");
    enable("snapshot, enabled again");
    snapshot_round(3, "snapshot, enabled again");
    check_counts("snapshot, end");
  endtask
`endif

  // Flags of the recorded dumps against the commit rounds, from the records' own indexes: a
  // channel's dump carries BEAM_COMMIT exactly when a commit of its beam lies strictly between its
  // previous dump (or START) and it
  task automatic check_commit_flags(longint unsigned start_target, longint unsigned commits[NP][$], string what,
                                    output int flagged[NC]);
    for (int ch = 0; ch < active; ch++) begin
      longint unsigned s;
      s = start_target;
      flagged[ch] = 0;
      for (int k = 0; k < got[ch].size(); k++) begin
        bit expected;
        int port;
        expected = 0;
        port = int'(cfgs[ch].port);
        for (int m = 0; m < commits[port].size(); m++)
          if (s < commits[port][m] && commits[port][m] < got[ch][k].index) expected = 1;
        check(got[ch][k].flags[ARR_DFLAG_BEAM_COMMIT] == expected,
              $sformatf("%s: channel %0d dump at %0d (previous %0d) BEAM_COMMIT %0d, expected %0d", what, ch,
                        got[ch][k].index, s, got[ch][k].flags[ARR_DFLAG_BEAM_COMMIT], expected));
        flagged[ch] += int'(got[ch][k].flags[ARR_DFLAG_BEAM_COMMIT]);
        s = got[ch][k].index;
      end
    end
  endtask

`ifdef REVIEW_BEAMS
  // Weight commits on a fixed beam (0) and an adaptive beam (1) while channels on every beam track
  task automatic commit_case();
    longint unsigned k_tic;
    longint unsigned target;
    longint unsigned commits[NP][$];
    bit [31:0] value;
    bit [31:0] refused;
    int flagged[NC];
    int w0_re[];
    int w0_im[];
    int w_re[];
    int w_im[];
    w0_re = new[NP];
    w0_im = new[NP];
    w_re = new[NP];
    w_im = new[NP];
    enable("commit: up");
    k_tic = (round_index + 3000) & ~64'd3;
    array_tics(k_tic, 32736);
    wr(REG_TB_CTRL, 32'h10);
    refused = 0;

    // Beam 0 fixed on new weights, beam 1 adaptive from identity, armed together for the tic
    for (int k = 0; k < NP; k++) begin
      w0_re[k] = test_rng.range(-9000, 9000);
      w0_im[k] = test_rng.range(-9000, 9000);
      w_re[k] = (k == 1) ? 16384 : 0;
      w_im[k] = 0;
    end
    w0_re[0] = 16384;
    write_beam(0, w0_re, w0_im, beam_cfg_word(0, 0, 0, 0, 1));
    write_beam(1, w_re, w_im, beam_cfg_word(1, 1, 4, 0, 1));
    arr_wr(ARR_ARM, 32'h3);
    // Writes to an armed shadow are refused and counted
    arr_wr(beam_reg(0, 12'h4), 32'h1111_2222, 1);
    arr_wr(beam_reg(1, ARR_BEAM_CFG), beam_cfg_word(0, 1, 0, 0, 0), 1);
    arr_wr(ARR_ARM, 32'h1, 1);
    refused += 3;
    rd_expect(REG_ARRAY + 16'(ARR_REFUSED), refused, "commit: ARRAY_REFUSED after writes to armed shadows");
    arr_rd(ARR_STATUS, value);
    check(value[11:8] == 4'h3, $sformatf("commit: ARRAY_STATUS 0x%h, beams 0 and 1 armed", value));
    target = k_tic - 1200;
    smp_resume();
    start_all(target, "commit");
    commits[0].push_back(k_tic);
    commits[1].push_back(k_tic);

    // First tic: the power estimate is taken from its snapshot, everything else is predicted
    wait_index(k_tic + 300);
    smp_pause();
    arr_rd(ARR_SNAP_POWER, value);
    amodel.power_sync = 1;
    amodel.power_sync_index = k_tic;
    amodel.power_sync_avg = value;
    arr_rd(ARR_SNAP_POWER_EXP, value);
    amodel.power_sync_exp = value[4:0];
    arr_rd(ARR_STATUS, value);
    check(value[11:8] == 4'h0, $sformatf("commit: ARRAY_STATUS 0x%h after the tic", value));
    for (int k = 0; k < NP; k++)
      rd_expect(REG_ARRAY + 16'(beam_reg(0, ARR_SNAP_W + 12'(4 * k))), {16'(w0_im[k]), 16'(w0_re[k])},
                $sformatf("commit: SNAP_W 0 %0d at the commit tic", k));
    run_review_models();
    check_array_regs("commit, first tic");
    smp_resume();

    // A shadow write without an arm on beam 0, then beam 1 frozen with KEEP at the second tic
    wait_index(k_tic + 32736 - 3000);
    for (int k = 0; k < NP; k++) begin
      w_re[k] = test_rng.range(-9000, 9000);
      w_im[k] = test_rng.range(-9000, 9000);
    end
    write_beam(0, w_re, w_im, beam_cfg_word(1, 0, 2, 1, 3));
    write_beam(1, w_re, w_im, beam_cfg_word(2, 1, 4, 0, 1, 1));
    arr_wr(ARR_ARM, 32'h2);
    commits[1].push_back(k_tic + 32736);
    wait_index(k_tic + 32736 + 2500);
    smp_pause();
    for (int k = 0; k < NP; k++)
      rd_expect(REG_ARRAY + 16'(beam_reg(0, ARR_SNAP_W + 12'(4 * k))), {16'(w0_im[k]), 16'(w0_re[k])},
                $sformatf("commit: SNAP_W 0 %0d at the second tic, shadow not armed", k));
    rd_expect(REG_ARRAY + 16'(beam_reg(0, ARR_GAIN_STATUS)), 32'h1, "commit: GAIN_STATUS 0, shadow not armed",
              32'h1F);
    run_review_models();
    check_array_regs("commit, second tic");
    smp_resume();
    stop_all("commit");
    smp_pause();
    run_review_models();
    compare_all("commit");
    check_commit_flags(target, commits, "commit", flagged);
    for (int ch = 0; ch < active; ch++)
      check(flagged[ch] == ((cfgs[ch].port == 0) ? 1 : (cfgs[ch].port == 1) ? 2 : 0),
            $sformatf("commit: channel %0d on beam %0d has %0d flagged dumps", ch, cfgs[ch].port, flagged[ch]));
    check(amodel.weight_sat == 0, $sformatf("commit: weight saturation 0x%h in the model", amodel.weight_sat));
    smp_resume();
  endtask
`endif

`ifdef REVIEW_BEAMS
  // A wideband jammer switched on at full scale and a pulsed interferer, every beam adaptive at the
  // largest stable step: no weight saturates, the output power settles, and everything stays
  // bit-exact to the model
  task automatic sn5_case();
    longint unsigned k_tic;
    bit [31:0] value;
    int w_re[];
    int w_im[];
    grd_array_src jam;
    grd_array_src pulse;
    real power[$];
    w_re = new[NP];
    w_im = new[NP];
    jam = agen.add_noise_jammer(40.0, 250.0, 15.0);
    pulse = agen.add_pulse_jammer(38.0, 0.9e6, 50.0e-6, 3.0e-6, 170.0, 10.0);
    agen.set_loading(9.0, 0.5);
    jam.t_on = 1.0e9;
    enable("sn5: up");
    k_tic = (round_index + 3000) & ~64'd3;
    array_tics(k_tic, 32736);
    wr(REG_TB_CTRL, 32'h10);
    for (int j = 0; j < NP; j++) begin
      for (int k = 0; k < NP; k++) begin
        w_re[k] = (k == j) ? 16384 : 0;
        w_im[k] = 0;
      end
      write_beam(j, w_re, w_im, beam_cfg_word(1, j, 1, 1, 0));
    end
    arr_wr(ARR_ARM, (32'(1) << NP) - 1);
    // Full scale from 6,000 rounds after the tic
    jam.t_on = (smp_next_due[0] + (real'(k_tic + 6000 - round_index) - 0.5) * smp_period[0]) * 1.0e-9;
    smp_resume();
    start_all(k_tic - 1000, "sn5");
    wait_index(k_tic + 200);
    smp_pause();
    arr_rd(ARR_SNAP_POWER, value);
    amodel.power_sync = 1;
    amodel.power_sync_index = k_tic;
    amodel.power_sync_avg = value;
    arr_rd(ARR_SNAP_POWER_EXP, value);
    amodel.power_sync_exp = value[4:0];
    smp_resume();
    for (int m = 0; m < 7; m++) begin
      longint unsigned first;
      longint unsigned sum;
      wait_samples(0, 4000);
      smp_pause();
      first = fe.ports[0].written.size();
      run_review_models();
      sum = 0;
      for (int n = int'(first); n < fe.ports[0].written.size(); n++) begin
        int level_i;
        int level_q;
        level_i = 2 * int'(fe.ports[0].written[n].sample.i) - 15;
        level_q = 2 * int'(fe.ports[0].written[n].sample.q) - 15;
        sum += longint'(level_i * level_i + level_q * level_q);
      end
      power.push_back(real'(sum) / real'(fe.ports[0].written.size() - first));
      check_array_regs($sformatf("sn5, segment %0d", m), 0);
      arr_rd(ARR_FLAGS, value);
      check(value[3:0] == 4'h0, $sformatf("sn5, segment %0d: ARRAY_FLAGS 0x%h, a weight saturated", m, value));
      smp_resume();
    end
    check(amodel.weight_sat == 0, $sformatf("sn5: weight saturation 0x%h in the model", amodel.weight_sat));
    note($sformatf("sn5: beam 0 power per 4,000 samples %p (code levels squared)", power));
    check(power[$] < 1.26 * power[$-1] && power[$] > 0.79 * power[$-1],
          $sformatf("sn5: beam 0 power %0.2f after %0.2f, not settled", power[$], power[$-1]));
    stop_all("sn5");
    smp_pause();
    run_review_models();
    compare_all("sn5");
    smp_resume();
  endtask
`endif

  // Port models from the element samples while the array is off
  task automatic anchor_elements(string what);
    longint unsigned w[NP];
    bit [31:0] value;
    smp_pause();
    read_write_indexes(32'h0, w);
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_DC_EST), value);
      fe.ports[p].dc_i = int'($signed(value[15:0]));
      fe.ports[p].dc_q = int'($signed(value[31:16]));
      check_aligned(0, w[0], p, w[p], what);
      anchor_edge[p] = smp_edges[p];
      anchor_w[p] = w[p];
      fe.ports[p].come_up(w[p]);
      fed_edge[p] = smp_edges[p];
    end
  endtask

`ifdef REVIEW_RETURN
  // STARTs accepted just before the enable, and just before the disable, with targets after the
  // ports come back: each START waits for its port and then runs on what the port now carries
  task automatic queued_case();
    longint unsigned now;
    longint unsigned target;
    longint unsigned w_end[NP];
    bit [31:0] down_before[NP];

    // Array off, STARTs queued, then the enable
    anchor_elements("queued: array off");
    smp_resume();
    for (int p = 0; p < NP; p++) rd(port_reg(p, REG_DOWN_COUNT), down_before[p]);
    read_tb_now(now);
    target = (now + 2500) & ~64'd3;
    start_all(target, "queued before the enable");
    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    anchor_array("queued: enabled");
    check(round_index + 200 < target, $sformatf("testbench: array up at %0d, the STARTs at %0d", round_index, target));
    for (int p = 0; p < NP; p++)
      rd_expect(port_reg(p, REG_DOWN_COUNT), down_before[p] + 1, $sformatf("queued, enable: DOWN_COUNT %0d", p));
    smp_resume();
    wait_index(target + 200);
    check_running("queued STARTs after the enable");
    wait_samples(0, 6000);
    stop_all("queued, enabled");
    smp_pause();
    run_review_models();
    compare_all("queued STARTs on the beams");
    smp_resume();

    // Array on, STARTs queued, then the disable
    for (int p = 0; p < NP; p++) rd(port_reg(p, REG_DOWN_COUNT), down_before[p]);
    read_tb_now(now);
    target = (now + 2500) & ~64'd3;
    start_all(target, "queued before the disable");
    arr_wr(ARR_CTRL, 32'h80);
    wait_samples(0, 200);
    check_array(0, 0, "queued, disabled");
    check_ports(1, "queued, disabled");
    for (int p = 0; p < NP; p++)
      rd_expect(port_reg(p, REG_DOWN_COUNT), down_before[p] + 1, $sformatf("queued, disable: DOWN_COUNT %0d", p));
    anchor_elements("queued: disabled");
    for (int p = 0; p < NP; p++)
      check(anchor_w[p] + 200 < target, $sformatf("testbench: port %0d up at %0d, the STARTs at %0d", p, anchor_w[p],
                                                  target));
    smp_resume();
    wait_index(target + 200);
    check_running("queued STARTs after the disable");
    wait_samples(0, 6000);
    stop_all("queued, disabled");
    smp_pause();
    run_models(w_end);
    ring_consume();
    for (int ch = 0; ch < active; ch++) begin
      compare_channel(ch, 0);
      check(got[ch].size() >= 2, $sformatf("queued, disabled: channel %0d has %0d records", ch, got[ch].size()));
    end
    smp_resume();
  endtask
`endif

`ifdef REVIEW_RETURN
  // A fixed beam armed while the array is down and unpaired: its target tic passes while down, the
  // arm waits, and the shadow is applied at the first round of the next up period
  task automatic commit_down_case();
    longint unsigned now;
    longint unsigned k_tic;
    bit [31:0] value;
    bit [31:0] tic_before;
    bit [31:0] seq_before;
    bit [31:0] lo;
    bit [31:0] hi;
    int w_re[];
    int w_im[];
    w_re = new[NP];
    w_im = new[NP];
    enable("commit while down: up");
    smp_resume();
    read_tb_now(now);
    k_tic = (now + 2500) & ~64'd3;
    tic_at(k_tic);
    wr(REG_TB_CTRL, 32'h10);
    rd(REG_TIC_COUNT, tic_before);
    arr_rd(ARR_SNAP_SEQ, seq_before);

    // Element reset alone: down and unpaired, then the arm
    smp_rst_req[VICTIM] = 0;
    wait_samples(0, 150);
    smp_rst_req[VICTIM] = 1;
    wait_samples(0, 100);
    check_array(0, 1, "commit while down: unpaired");
    for (int k = 0; k < NP; k++) begin
      w_re[k] = test_rng.range(-9000, 9000);
      w_im[k] = test_rng.range(-9000, 9000);
    end
    write_beam(0, w_re, w_im, beam_cfg_word(0, 0, 0, 0, 2));
    read_tb_now(now);
    check(now + 64 <= k_tic, $sformatf("testbench: arm at T = %0d, the tic at %0d", now, k_tic));
    arr_wr(ARR_ARM, 32'h1);
    arr_wr(beam_reg(0, ARR_BEAM_CFG), 32'h0, 1);
    wait_index(k_tic + 600);
    rd_expect(REG_TIC_COUNT, tic_before + 1, "commit while down: TIC_COUNT");
    rd_expect(REG_ARRAY + 16'(ARR_SNAP_SEQ), seq_before, "commit while down: SNAP_SEQ with no round at the tic");
    arr_rd(ARR_STATUS, value);
    check(value[8] == 1'b1, $sformatf("commit while down: ARRAY_STATUS 0x%h, beam 0 no longer armed", value));
    rd_expect(REG_ARRAY + 16'(beam_reg(0, ARR_GAIN_STATUS)), 32'h0, "commit while down: gain in use", 32'h1F);

    // Every element together: the arm applies at the first round
    for (int p = 0; p < NP; p++) smp_rst_req[p] = 0;
    wait_samples(0, 60);
    for (int p = 0; p < NP; p++) smp_rst_req[p] = 1;
    wait_array_up();
    arr_rd(ARR_STATUS, value);
    check(value[8] == 1'b0, $sformatf("commit while down: ARRAY_STATUS 0x%h, beam 0 still armed once up", value));
    rd_expect(REG_ARRAY + 16'(beam_reg(0, ARR_GAIN_STATUS)), 32'h2, "commit while down: gain in use once up",
              32'h1F);
    wait_samples(0, 200);
    anchor_array("commit while down: back up");

    // A snapshot of the committed weights, and channels on every beam against the model
    read_tb_now(now);
    k_tic = (now + 1500) & ~64'd3;
    arr_rd(ARR_SNAP_SEQ, seq_before);
    tic_at(k_tic);
    smp_resume();
    wait_index(k_tic + 200);
    arr_rd(ARR_SNAP_INDEX_LO, lo);
    arr_rd(ARR_SNAP_INDEX_HI, hi);
    check({hi, lo} == k_tic, $sformatf("commit while down: SNAP_INDEX %0d, the tic at %0d", {hi, lo}, k_tic));
    rd_expect(REG_ARRAY + 16'(ARR_SNAP_SEQ), seq_before + 1, "commit while down: SNAP_SEQ");
    for (int k = 0; k < NP; k++)
      rd_expect(REG_ARRAY + 16'(beam_reg(0, ARR_SNAP_W + 12'(4 * k))), {16'(w_im[k]), 16'(w_re[k])},
                $sformatf("commit while down: SNAP_W 0 %0d", k));
    rd_expect(REG_ARRAY + 16'(beam_reg(0, ARR_SNAP_GAIN)), 32'h2, "commit while down: SNAP_GAIN 0");
    wr(REG_TB_CTRL, 32'h0);
    smp_pause();
    run_review_models();
    check_array_regs("commit while down", 0);
    beam_segment("commit while down: back up");
  endtask
`endif

`ifdef REVIEW_RETURN
  // Adaptive beams, automatic gains and the covariance running through a pairing error: the round
  // of the forced edge is lost, every later round keeps its index, and the weights, gains,
  // snapshots and covariance carry on by the round count, bit-exact to the model
  task automatic pairing_adapt_case();
    longint unsigned now;
    longint unsigned now_before;
    longint unsigned k_tic;
    longint unsigned lost_edge;
    longint unsigned w[NP];
    bit [31:0] value;
    int w_re[];
    int w_im[];
    w_re = new[NP];
    w_im = new[NP];
    enable("pairing, adaptive: up");
    k_tic = (round_index + 3000) & ~64'd3;
    array_tics(k_tic, 32736);
    wr(REG_TB_CTRL, 32'h10);
    arr_wr(ARR_COV_WINDOW, 1200);
    for (int k = 0; k < NP; k++) begin
      w_re[k] = test_rng.range(-12000, 12000);
      w_im[k] = test_rng.range(-12000, 12000);
    end
    w_re[0] = 16384;
    write_beam(0, w_re, w_im, beam_cfg_word(0, 0, 0, 0, 1));
    for (int j = 1; j < NP; j++) begin
      for (int k = 0; k < NP; k++) begin
        w_re[k] = (k == j) ? 16384 : 0;
        w_im[k] = 0;
      end
      write_beam(j, w_re, w_im, beam_cfg_word(1, j, (j == 1) ? 3 : 5, 1, 0));
    end
    arr_wr(ARR_ARM, (32'(1) << NP) - 1);
    smp_resume();
    start_all(k_tic - 1200, "pairing, adaptive");
    wait_index(k_tic + 300);
    smp_pause();
    arr_rd(ARR_SNAP_POWER, value);
    amodel.power_sync = 1;
    amodel.power_sync_index = k_tic;
    amodel.power_sync_avg = value;
    arr_rd(ARR_SNAP_POWER_EXP, value);
    amodel.power_sync_exp = value[4:0];
    run_review_models();
    check_array_regs("pairing, adaptive, first tic");
    smp_resume();

    // The forced entry is the one written at the edge between the two falling edges, and its
    // round is lost
    wait_samples(0, 3000);
    read_tb_now(now_before);
    force_tag_behind();
    lost_edge = smp_edges[VICTIM] - 1;
    pair_errors++;
    downs++;
    wait_samples(0, 400);
    check_counts("pairing, adaptive");
    check_array(1, 0, "pairing, adaptive, back up");
    check_stopped("pairing, adaptive");
    smp_pause();
    settle_runs((now_before & ~64'hFF) - 256);
    run_review_models(lost_edge);
    round_edge++;
    round_index++;
    round_first = 1;
    feed_review(smp_edges[0]);
    read_write_indexes(32'h10, w);
    for (int p = 0; p < NP; p++)
      check(w[p] == round_index, $sformatf("pairing, adaptive: beam %0d at index %0d, the model at %0d", p, w[p],
                                           round_index));
    ring_consume();
    for (int ch = 0; ch < active; ch++) compare_array_channel(ch, 0);
    smp_resume();

    // Channels again, through the next tic
    read_tb_now(now);
    start_all((now + 1200) & ~64'd3, "pairing, adaptive, after");
    wait_index(k_tic + 32736 + 2000);
    stop_all("pairing, adaptive, after");
    smp_pause();
    run_review_models();
    check_array_regs("pairing, adaptive, second tic");
    check_covariance("pairing, adaptive, second tic");
    compare_all("pairing, adaptive, after");
    smp_resume();
  endtask
`endif

`ifdef REVIEW_EDGES
  // A tic and an arm at the index of the first round after a pairing error, with STARTs queued for
  // that index: the tic fires before the round enters the combiner, so it takes no snapshot, the
  // commit applies at that round, and the channels start on it with no commit flag
  task automatic pairing_tic_case();
    longint unsigned force_edge;
    longint unsigned k_tic;
    longint unsigned lost_edge;
    longint unsigned commits[NP][$];
    longint unsigned w[NP];
    bit [31:0] tic_before;
    bit [31:0] seq_before;
    bit [31:0] value;
    int flagged[NC];
    int w_re[];
    int w_im[];
    w_re = new[NP];
    w_im = new[NP];
    enable("pairing tic: up");
    force_edge = smp_edges[0] + 2000;
    while (index_of(force_edge + 1) % 4 != 0) force_edge++;
    k_tic = index_of(force_edge + 1);
    array_tics(k_tic, 32736);
    wr(REG_TB_CTRL, 32'h10);
    rd(REG_TIC_COUNT, tic_before);
    arr_rd(ARR_SNAP_SEQ, seq_before);
    for (int k = 0; k < NP; k++) begin
      w_re[k] = test_rng.range(-9000, 9000);
      w_im[k] = test_rng.range(-9000, 9000);
    end
    w_re[0] = 16384;
    write_beam(0, w_re, w_im, beam_cfg_word(0, 0, 0, 0, 0));
    arr_wr(ARR_ARM, 32'h1);
    start_all(k_tic, "pairing tic");
    commits[0].push_back(k_tic);

    // The entry written at force_edge has its tag one behind, so that round is lost and the
    // next is the first of the new up period
    smp_resume();
    wait (smp_edges[VICTIM] >= force_edge);
    force_tag_behind();
    lost_edge = force_edge;
    pair_errors++;
    downs++;
    wait_samples(0, 2000);
    check_counts("pairing tic");
    check_array(1, 0, "pairing tic, back up");
    rd_expect(REG_TIC_COUNT, tic_before + 1, "pairing tic: TIC_COUNT");
    rd_expect(REG_ARRAY + 16'(ARR_SNAP_SEQ), seq_before, "pairing tic: SNAP_SEQ, no snapshot at the first round");
    arr_rd(ARR_STATUS, value);
    check(value[11:8] == 4'h0, $sformatf("pairing tic: ARRAY_STATUS 0x%h, beam 0 still armed", value));
    check_running("pairing tic");
    smp_pause();
    feed_review(lost_edge);
    // The lost round's index is never written. The channels start after it, in a new word, but
    // the channel model wants every sample of the block, so it gets an erased stand-in.
    for (int p = 0; p < NP; p++) begin
      smp_t stand_in;
      stand_in = '0;
      stand_in.erased = 1'b1;
      fe.ports[p].push_written(round_index, stand_in);
    end
    round_edge++;
    round_index++;
    round_first = 1;
    check(round_index == k_tic, $sformatf("testbench: first round at %0d, the tic at %0d", round_index, k_tic));
    feed_review(smp_edges[0]);
    read_write_indexes(32'h10, w);
    for (int p = 0; p < NP; p++)
      check(w[p] == round_index, $sformatf("pairing tic: beam %0d at index %0d, the model at %0d", p, w[p],
                                           round_index));
    check_array_regs("pairing tic");
    smp_resume();
    wait_samples(0, 4000);
    stop_all("pairing tic");
    smp_pause();
    run_review_models();
    compare_all("pairing tic");
    check_commit_flags(k_tic, commits, "pairing tic", flagged);
    smp_resume();
  endtask
`endif

  // Register map of the array window from the table alone, with the array off: reset values,
  // field masks, read-only and unmapped addresses, strobes, and the arm that applies at once while
  // EN is clear, with the gain clamped to its range
  task automatic reg_write_expect(bit [15:0] addr, bit [31:0] value, bit [1:0] expected, string what,
                                  bit [3:0] strb = 4'hF);
    bit [1:0] resp;
    axil_write(addr, value, resp, strb);
    check(resp == expected, $sformatf("%s: write of 0x%h to 0x%h answered %0d, expected %0d", what, value, addr, resp,
                                      expected));
  endtask

`ifdef REVIEW_EDGES
  task automatic regs_case();
    bit [31:0] cfg_mask;
    bit [31:0] value;
    int pairs;
    pairs = NP * (NP + 1) / 2;
    cfg_mask = (NP > 2) ? 32'h001F_1F37 : 32'h001F_1F17;

    // Reset values
    rd_expect(REG_ARRAY + 16'(ARR_CTRL), 32'h80, "reset ARRAY_CTRL");
    foreach (ARR_RESET_ZERO[i]) rd_expect(REG_ARRAY + 16'(ARR_RESET_ZERO[i]), 0, $sformatf("reset 0x%h", ARR_RESET_ZERO[i]));
    for (int i = 0; i < ARR_MAX * (ARR_MAX + 1) / 2; i++) begin
      rd_expect(REG_ARRAY + 16'(ARR_COV + 12'(8 * i)), 0, $sformatf("reset COV_RE %0d", i));
      rd_expect(REG_ARRAY + 16'(ARR_COV + 12'(8 * i + 4)), 0, $sformatf("reset COV_IM %0d", i));
    end
    for (int j = 0; j < ARR_MAX; j++) begin
      bit mapped;
      mapped = j < NP;
      for (int k = 0; k < ARR_MAX; k++) begin
        rd_expect(REG_ARRAY + 16'(beam_reg(j, 12'(4 * k))), (mapped && k < NP && k == j) ? 32'h4000 : 32'h0,
                  $sformatf("reset W_SHADOW %0d %0d", j, k));
        rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_SNAP_W + 12'(4 * k))), 0, $sformatf("reset SNAP_W %0d %0d", j, k));
      end
      rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_BEAM_CFG)), mapped ? (32'(j) << 4) & cfg_mask : 32'h0,
                $sformatf("reset BEAM_CFG %0d", j));
      rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_GAIN_STATUS)), 0, $sformatf("reset GAIN_STATUS %0d", j));
      rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_SNAP_GAIN)), 0, $sformatf("reset SNAP_GAIN %0d", j));
    end

    // Field masks of the RW registers
    reg_write_expect(REG_ARRAY + 16'(ARR_CTRL), 32'hFFFF_FFFE, AXI_RESP_OKAY, "ARRAY_CTRL");
    rd_expect(REG_ARRAY + 16'(ARR_CTRL), 32'hF0, "ARRAY_CTRL fields");
    reg_write_expect(REG_ARRAY + 16'(ARR_CTRL), 32'h80, AXI_RESP_OKAY, "ARRAY_CTRL");
    reg_write_expect(REG_ARRAY + 16'(ARR_COV_WINDOW), 32'hFFFF_FFFF, AXI_RESP_OKAY, "COV_WINDOW");
    rd_expect(REG_ARRAY + 16'(ARR_COV_WINDOW), 32'hFFFF, "COV_WINDOW fields");
    reg_write_expect(REG_ARRAY + 16'(ARR_COV_WINDOW), 32'h0, AXI_RESP_OKAY, "COV_WINDOW");
    for (int j = 0; j < NP; j++) begin
      reg_write_expect(REG_ARRAY + 16'(beam_reg(j, ARR_BEAM_CFG)), 32'hFFFF_FFFF, AXI_RESP_OKAY, "BEAM_CFG");
      rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_BEAM_CFG)), cfg_mask, $sformatf("BEAM_CFG %0d fields", j));
      reg_write_expect(REG_ARRAY + 16'(beam_reg(j, 12'h0)), 32'hA5C3_5A3C, AXI_RESP_OKAY, "W_SHADOW");
      rd_expect(REG_ARRAY + 16'(beam_reg(j, 12'h0)), 32'hA5C3_5A3C, $sformatf("W_SHADOW %0d 0", j));
    end

    // Read-only registers ignore writes
    foreach (ARR_RESET_ZERO[i]) begin
      if (ARR_RESET_ZERO[i] == ARR_FLAGS || ARR_RESET_ZERO[i] == ARR_ARM || ARR_RESET_ZERO[i] == ARR_COV_WINDOW)
        continue;
      reg_write_expect(REG_ARRAY + 16'(ARR_RESET_ZERO[i]), 32'hFFFF_FFFF, AXI_RESP_OKAY, "read-only");
      rd_expect(REG_ARRAY + 16'(ARR_RESET_ZERO[i]), 0, $sformatf("read-only 0x%h after a write", ARR_RESET_ZERO[i]));
    end
    reg_write_expect(REG_ARRAY + 16'(ARR_FLAGS), 32'hFFFF_FFFF, AXI_RESP_OKAY, "ARRAY_FLAGS");
    rd_expect(REG_ARRAY + 16'(ARR_FLAGS), 0, "ARRAY_FLAGS after a write of ones");

    // Unmapped addresses read 0 and ignore writes
    for (int a = 'h034; a < 'h040; a += 4) begin
      reg_write_expect(REG_ARRAY + 16'(a), 32'hFFFF_FFFF, AXI_RESP_OKAY, "unmapped");
      rd_expect(REG_ARRAY + 16'(a), 0, $sformatf("unmapped 0x%h", a));
    end
    for (int i = pairs; i < ARR_MAX * (ARR_MAX + 1) / 2; i++)
      rd_expect(REG_ARRAY + 16'(ARR_COV + 12'(8 * i)), 0, $sformatf("unmapped COV_RE %0d", i));
    rd_expect(REG_ARRAY + 16'h0FFC, 0, "unmapped 0xFFC");
    for (int j = 0; j < ARR_MAX; j++)
      for (int k = 0; k < ARR_MAX; k++) begin
        if (j < NP && k < NP) continue;
        reg_write_expect(REG_ARRAY + 16'(beam_reg(j, 12'(4 * k))), 32'h1234_5678, AXI_RESP_OKAY, "unmapped weight");
        rd_expect(REG_ARRAY + 16'(beam_reg(j, 12'(4 * k))), 0, $sformatf("unmapped W_SHADOW %0d %0d", j, k));
      end

    // Strobes other than all four are refused and write nothing
    reg_write_expect(REG_ARRAY + 16'(beam_reg(0, 12'h0)), 32'h0000_1111, AXI_RESP_SLVERR, "two strobes", 4'h3);
    rd_expect(REG_ARRAY + 16'(beam_reg(0, 12'h0)), 32'hA5C3_5A3C, "W_SHADOW 0 0 after a refused strobe");
    reg_write_expect(REG_ARRAY + 16'(ARR_ARM), 32'h1, AXI_RESP_SLVERR, "ARRAY_ARM with one strobe", 4'h1);
    rd_expect(REG_ARRAY + 16'(beam_reg(0, ARR_GAIN_STATUS)), 0, "GAIN_STATUS 0 after a refused arm");

    // With EN clear an arm applies at once, the gain clamped to -8..12
    begin
      int gains[4] = '{-16, 15, -8, 5};
      int expect_gain[4] = '{-8, 12, -8, 5};
      foreach (gains[g]) begin
        for (int j = 0; j < NP; j++) begin
          reg_write_expect(REG_ARRAY + 16'(beam_reg(j, 12'(4 * j))), 32'h4000, AXI_RESP_OKAY, "identity");
          reg_write_expect(REG_ARRAY + 16'(beam_reg(j, ARR_BEAM_CFG)), beam_cfg_word(0, j, 0, 0, gains[g]),
                           AXI_RESP_OKAY, "BEAM_CFG");
        end
        reg_write_expect(REG_ARRAY + 16'(ARR_ARM), 32'hF, AXI_RESP_OKAY, "ARRAY_ARM of every beam bit");
        rd_expect(REG_ARRAY + 16'(ARR_ARM), 0, $sformatf("ARRAY_ARM after an arm with EN clear (gain %0d)", gains[g]));
        rd_expect(REG_ARRAY + 16'(ARR_STATUS), 0, "ARRAY_STATUS after an arm with EN clear");
        for (int j = 0; j < NP; j++)
          rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_GAIN_STATUS)), 32'(5'(expect_gain[g])),
                    $sformatf("GAIN_STATUS %0d after an arm of gain %0d", j, gains[g]), 32'h1F);
      end
    end
    rd_expect(REG_ARRAY + 16'(ARR_REFUSED), 0, "ARRAY_REFUSED at the end");
  endtask
`endif

  // Time marks in array mode: a mark on the reference element is captured with its round's index,
  // and a mark on a sample drained while the array is down is lost
  task automatic mark_check(bit expect_taken, bit [31:0] count_before, longint unsigned from_edge, string what);
    longint unsigned marked;
    bit [31:0] lo;
    bit [31:0] hi;
    marked = 0;
    for (longint unsigned e = from_edge; e < smp_edges[0]; e++)
      if (smp_log[0][e].mark) begin
        marked = e;
        break;
      end
    check(marked != 0, $sformatf("testbench: %s: no marked sample", what));
    rd_expect(REG_MARK_COUNT, count_before + (expect_taken ? 1 : 0), {what, ": MARK_COUNT"});
    check_irq(IRQ_TIME_MARK, expect_taken, what);
    if (expect_taken && marked != 0) begin
      rd(REG_MARK_LO, lo);
      rd(REG_MARK_HI, hi);
      check({hi, lo} == index_of(marked), $sformatf("%s: MARK %0d, the marked sample's round is at %0d", what, {hi, lo},
                                                    index_of(marked)));
    end
  endtask

`ifdef REVIEW_EDGES
  task automatic mark_case();
    bit [31:0] count_before;
    longint unsigned from_edge;
    enable("mark: up");
    smp_resume();
    for (int m = 0; m < 3; m++) begin
      string what;
      what = $sformatf("mark %0d while up", m);
      rd(REG_MARK_COUNT, count_before);
      wr(REG_IRQ_STATUS, 32'hFFFF);
      from_edge = smp_edges[0];
      mark_pulse(0, 1 + m);
      wait_samples(0, 200);
      mark_check(1, count_before, from_edge, what);
    end

    // Down and unpaired: a mark is lost
    smp_rst_req[VICTIM] = 0;
    wait_samples(0, 100);
    smp_rst_req[VICTIM] = 1;
    wait_samples(0, 100);
    check_array(0, 1, "mark: unpaired");
    rd(REG_MARK_COUNT, count_before);
    wr(REG_IRQ_STATUS, 32'hFFFF);
    from_edge = smp_edges[0];
    mark_pulse(0, 2);
    wait_samples(0, 200);
    mark_check(0, count_before, from_edge, "mark while down");

    // Back up: marks are captured again at the new rounds' indexes
    for (int p = 0; p < NP; p++) smp_rst_req[p] = 0;
    wait_samples(0, 60);
    for (int p = 0; p < NP; p++) smp_rst_req[p] = 1;
    wait_array_up();
    wait_samples(0, 200);
    anchor_array("mark: back up");
    smp_resume();
    rd(REG_MARK_COUNT, count_before);
    wr(REG_IRQ_STATUS, 32'hFFFF);
    from_edge = smp_edges[0];
    mark_pulse(0, 1);
    wait_samples(0, 200);
    mark_check(1, count_before, from_edge, "mark after the return");
  endtask
`endif

  initial begin
    watchdog_cycles = 4_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "pairing";
    if ($value$plusargs("RESET_VICTIM=%d", reset_victim)) follow_slack = (reset_victim == 0) ? 1 : 0;
    #1;
    array_e2e_init();
    review_init();
    case (case_name)
`ifdef REVIEW_EVENTS
      "pairing": pairing_case();
`endif
`ifdef REVIEW_EVENTS
      "overflow": overflow_case();
`endif
`ifdef REVIEW_EVENTS
      "sn1": sn1_case();
`endif
`ifdef REVIEW_BEAMS
      "snapshot": snapshot_case();
`endif
`ifdef REVIEW_BEAMS
      "commit": commit_case();
`endif
`ifdef REVIEW_BEAMS
      "sn5": sn5_case();
`endif
`ifdef REVIEW_RETURN
      "queued": queued_case();
`endif
`ifdef REVIEW_RETURN
      "commit_down": commit_down_case();
`endif
`ifdef REVIEW_RETURN
      "pairing_adapt": pairing_adapt_case();
`endif
`ifdef REVIEW_EDGES
      "pairing_tic": pairing_tic_case();
`endif
`ifdef REVIEW_EDGES
      "regs": regs_case();
`endif
`ifdef REVIEW_EDGES
      "mark": mark_case();
`endif
      default: fail({"unknown case ", case_name});
    endcase
    finish_test();
  end
endmodule
