// Array mode under events: enable and disable with channels running, element resets alone and
// together, a refused enable, an extra clock edge, tic and PPS while the array is down, the largest
// step under a full-scale jammer and pulses, the covariance swap and a core reset; the large
// build defines GRD_TOP_LARGE first
module tb_top_array_events;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_top_array.svh"

  localparam int CHANNELS = 2 * NP;
  localparam bit [31:0] PORT_DC = 32'h0000_0031;
  localparam int LATENCY_SAMPLES = 3;

  string case_name;
  longint unsigned event_edge;
  int unsigned downs;
  // No stimulus at the pins gives a pairing error under the integration rule, so this stays 0
  int unsigned pair_errors;

  task automatic events_scene();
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

  task automatic events_init();
    bring_up();
    events_scene();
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

  task automatic clear_irqs();
    wr(REG_IRQ_STATUS, 32'hFFFF);
  endtask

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

  // Every channel stopped with reason PORT, or at least not running
  task automatic check_stopped(string what, bit by_port);
    bit [31:0] value;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      rd(ch_reg(ch, REG_CH_STATE), value);
      check(value[0] == 0 && (!by_port || value[3:1] == STOP_PORT),
            $sformatf("%s: channel %0d CH_STATE 0x%h", what, ch, value));
    end
  endtask

  task automatic start_all(longint unsigned target, string what);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      send(start_words(ch, target, 0.0), $sformatf("%s: START of channel %0d", what, ch));
      cmds.running[ch] = 1;
    end
  endtask

  // The channels' runs end at a port down that the model does not follow: dumps before settle must
  // be there, and none that the model lacks
  task automatic settle_runs(longint unsigned settle);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      run_settle[ch].push_back(settle);
      cmds.running[ch] = 0;
    end
  endtask

  task automatic stop_all(string what);
    longint unsigned now;
    read_tb_now(now);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      send(make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0), $sformatf("%s: STOP of channel %0d", what, ch));
      runners[ch].stop_valid = 1;
      runners[ch].stop_block = (now >> 8) + 1;
      cmds.running[ch] = 0;
    end
    settle_runs(256 * ((now >> 8) - 3));
    wait_samples(0, 1200);
  endtask

  // Channels on every beam from an anchor: identity beams are their elements, so a beam off by a
  // sample from its element, or from another beam, shows in the dumps
  task automatic beam_segment(string what, int samples = 6000);
    longint unsigned now;
    smp_resume();
    read_tb_now(now);
    start_all((now + 1500) & ~64'd3, what);
    wait_samples(0, samples);
    stop_all(what);
    smp_pause();
    run_array_models();
    ring_consume();
    for (int ch = 0; ch < CHANNELS; ch++) compare_array_channel(ch, 0);
    smp_resume();
  endtask

  task automatic enable(string what);
    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    wait_samples(0, 300);
    check_ports(1, {what, " up"});
    anchor_array(what);
  endtask

  // Array enable and disable with channels running
  task automatic enable_case();
    longint unsigned now;
    longint unsigned now_before;
    bit [31:0] value;
    longint unsigned w[NP];

    // Array off, channels running, then the enable
    smp_pause();
    read_write_indexes(32'h0, w);
    for (int p = 0; p < NP; p++) begin
      anchor_edge[p] = smp_edges[p];
      anchor_w[p] = w[p];
      fe.ports[p].come_up(w[p]);
      fed_edge[p] = smp_edges[p];
    end
    smp_resume();
    read_tb_now(now);
    start_all((now + 1200) & ~64'd3, "array off");
    wait_samples(0, 4000);
    clear_irqs();
    read_tb_now(now_before);
    event_edge = smp_edges[0];
    arr_wr(ARR_CTRL, 32'h81);
    wait_array_up();
    wait_samples(0, 600);
    check_stopped("enable", 1);
    check_irq(IRQ_PORT_DOWN, 1, "enable");
    for (int p = 0; p < NP; p++) rd_expect(port_reg(p, REG_DOWN_COUNT), 1, $sformatf("enable: DOWN_COUNT %0d", p));
    check_ports(1, "after the enable");
    rd(REG_TB_STATUS, value);
    check(value[2:0] == 3'b100, $sformatf("enable: TB_STATUS 0x%h, expected live on port 0", value));
    read_tb_now(now);
    check(now > now_before + 500, $sformatf("enable: time base from %0d to %0d over 600 samples", now_before, now));
    smp_pause();
    for (int p = 0; p < NP; p++) feed_upto(p, event_edge);
    for (int ch = 0; ch < CHANNELS; ch++) runners[ch].run(fe.ports, (fe.ports[cfgs[ch].port].w >> 8) - 1);
    settle_runs((now_before & ~64'hFF) - 256);
    smp_resume();
    anchor_array("enabled");
    beam_segment("enabled");

    // Channels running, then the disable
    read_tb_now(now);
    start_all((now + 1200) & ~64'd3, "array on");
    wait_samples(0, 4000);
    clear_irqs();
    read_tb_now(now_before);
    event_edge = smp_edges[0];
    arr_wr(ARR_CTRL, 32'h80);
    wait_samples(0, 600);
    check_array(0, 0, "disable");
    check_stopped("disable", 1);
    check_irq(IRQ_PORT_DOWN, 1, "disable");
    check_irq(IRQ_ARRAY_DOWN, 0, "disable");
    check_ports(1, "after the disable");
    smp_pause();
    run_array_models(event_edge);
    settle_runs((now_before & ~64'hFF) - 256);
    ring_consume();
    for (int ch = 0; ch < CHANNELS; ch++) compare_array_channel(ch, 0);

    // Array off again: the port models take the element samples from a new anchor
    read_write_indexes(32'h0, w);
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_DC_EST), value);
      fe.ports[p].dc_i = int'($signed(value[15:0]));
      fe.ports[p].dc_q = int'($signed(value[31:16]));
      check_aligned(0, w[0], p, w[p], "after the disable");
      anchor_edge[p] = smp_edges[p];
      anchor_w[p] = w[p];
      fe.ports[p].come_up(w[p]);
      fed_edge[p] = smp_edges[p];
    end
    smp_resume();
    read_tb_now(now);
    start_all((now + 1200) & ~64'd3, "off again");
    wait_samples(0, 5000);
    stop_all("off again");
    smp_pause();
    run_models(w);
    ring_consume();
    for (int ch = 0; ch < CHANNELS; ch++) compare_channel(ch, 0);
    check_counts("enable and disable");
    smp_resume();
  endtask

  // Element p's sample domain in reset for some samples, released on the sample clock
  task automatic reset_elements(bit [NP-1:0] which, int samples);
    for (int p = 0; p < NP; p++) if (which[p]) smp_rst_req[p] = 0;
    wait_samples(0, samples);
    for (int p = 0; p < NP; p++) if (which[p]) smp_rst_req[p] = 1;
    wait_samples(0, 4);
  endtask

  // One element reset alone under traffic, a refused enable, then every element reset together
  task automatic unpaired_case();
    longint unsigned now;
    longint unsigned now_before;
    bit [31:0] value;
    enable("first up");
    beam_segment("first up");
    for (int p = 0; p < NP; p++) begin
      string what;
      what = $sformatf("element %0d reset alone", p);
      read_tb_now(now);
      start_all((now + 1200) & ~64'd3, what);
      wait_samples(0, 3000);
      clear_irqs();
      read_tb_now(now_before);
      event_edge = smp_edges[0];
      reset_elements(NP'(1) << p, 80);
      // The register path takes an access at once after the release
      arr_rd(ARR_STATUS, value);
      check(value[1:0] == 2'b10, $sformatf("%s: ARRAY_STATUS 0x%h right after the release", what, value));
      downs += 2;
      wait_samples(0, 500);
      check_array(0, 1, what);
      check_irq(IRQ_ARRAY_DOWN, 1, what);
      check_stopped(what, 1);
      check_ports(0, what);
      check_counts(what);
      wait_samples(0, 1000);
      check_ports(0, {what, ", later"});
      check_array(0, 1, {what, ", later"});
      smp_pause();
      run_array_models(event_edge);
      settle_runs((now_before & ~64'hFF) - 256);
      ring_consume();
      for (int ch = 0; ch < CHANNELS; ch++) compare_array_channel(ch, 0);
      smp_resume();

      // Enable refused while unpaired: disable first, then the enable is refused
      if (p == 0) begin
        arr_wr(ARR_CTRL, 32'h80);
        wait_samples(0, 300);
        clear_irqs();
        arr_wr(ARR_CTRL, 32'h81, 1, 1);
        check_irq(IRQ_ARRAY_DOWN, 1, "refused enable");
        arr_expect(ARR_REFUSED, "refused enable ARRAY_REFUSED");
        arr_expect(ARR_FLAGS, "refused enable ARRAY_FLAGS", 32'h100);
        arr_expect(ARR_CTRL, "refused enable ARRAY_CTRL");
        check_array(0, 1, "refused enable");
        check_ports(1, "array off while unpaired");
        arr_wr(ARR_FLAGS, 32'h100);
        reset_elements('1, 60);
        wait_samples(0, 300);
        check_array(0, 0, "every element reset, array off");
        enable("enabled after pairing");
      end else begin
        // Every element reset together while EN stays set: the array comes up by itself
        reset_elements('1, 60);
        wait_array_up();
        wait_samples(0, 300);
        check_array(1, 0, $sformatf("element %0d: every element reset", p));
        check_ports(1, $sformatf("element %0d: every element reset", p));
        anchor_array($sformatf("element %0d: back", p));
      end
      beam_segment($sformatf("element %0d: back", p));
    end
  endtask

  // An extra edge on one element's clock: a pairing error, and the array back up through aligning
  task automatic extra_edge(int p);
    wait (smp_clk[p] == 1'b1);
    wait (smp_clk[p] == 1'b0);
    #(smp_period[p] * 0.25);
    smp_clk[p] = 1'b1;
    #(smp_period[p] * 0.1);
    smp_clk[p] = 1'b0;
  endtask

  // An extra edge on the last element's clock shifts its count for good without a pairing error:
  // the array stays up, and the element's samples pair with the others' of the next instant
  task automatic extra_edge_case();
    longint unsigned now;
    int shift;
    enable("first up");
    beam_segment("first up");
    clear_irqs();
    event_edge = smp_edges[0];
    extra_edge(NP - 1);
    offset_edge[NP-1] = smp_edges[0];
    offset_next[NP-1] = elem_offset[NP-1] - 1;
    if ($value$plusargs("SHIFT=%d", shift)) offset_next[NP-1] = elem_offset[NP-1] + shift;
    wait_samples(0, 600);
    check_array(1, 0, "after the extra edge");
    check_irq(IRQ_ARRAY_DOWN, 0, "extra edge");
    check_irq(IRQ_PORT_DOWN, 0, "extra edge");
    check_counts("extra edge");
    check_ports(1, "after the extra edge");
    smp_pause();
    feed_rounds(event_edge);
    anchor_array("after the extra edge");
    beam_segment("after the extra edge");
  endtask

  // The tic and PPS follow element 0's count while the array is down
  function automatic longint unsigned edge_at(longint unsigned index);
    return round_edge + (index - round_index);
  endfunction

  task automatic check_follows(longint unsigned event_cycle, longint unsigned index, string what);
    longint unsigned lo;
    longint unsigned hi;
    lo = smp_log[0][edge_at(index - 1)].core_cycle;
    hi = smp_log[0][edge_at(index - 1)].core_cycle + longint'($ceil(LATENCY_SAMPLES * SMP_PERIOD / CORE_PERIOD));
    if (event_cycle <= lo || event_cycle > hi)
      fail($sformatf("%s at cycle %0d, expected in (%0d, %0d]", what, event_cycle, lo, hi));
  endtask

  task automatic tic_case();
    longint unsigned tic_index;
    longint unsigned pps_index;
    bit [31:0] tic_before;
    bit [31:0] lo;
    bit [31:0] hi;
    string what;
    longint unsigned old_index;
    longint unsigned old_edge;
    what = $sformatf("element %0d reset alone", NP - 1);
    enable("tic: up");
    old_index = round_index;
    old_edge = round_edge;
    rd(REG_TIC_COUNT, tic_before);
    tic_index = (round_index + 900) & ~64'd3;
    pps_index = round_index + 1300;
    wr(REG_TIC_NEXT_LO, tic_index[31:0]);
    wr(REG_TIC_NEXT_HI, tic_index[63:32]);
    wr(REG_PPS_NEXT_LO, pps_index[31:0]);
    wr(REG_PPS_NEXT_HI, pps_index[63:32]);
    wr(REG_PPS_WIDTH, 40);
    wr(REG_TB_CTRL, 32'h30);
    irq_rise.delete();
    pps_rise.delete();
    pps_fall.delete();
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_TIC);
    smp_resume();
    wait_samples(0, 300);
    smp_rst_req[NP-1] = 0;
    wait (smp_edges[0] >= edge_at(pps_index + 100));
    check_array(0, 0, {what, ", held"});
    smp_rst_req[NP-1] = 1;
    wait_samples(0, 300);
    rd_expect(REG_TIC_COUNT, tic_before + 1, {what, ": TIC_COUNT"});
    check(irq_rise.size() == 1, $sformatf("%s: %0d tic interrupts", what, irq_rise.size()));
    if (irq_rise.size() == 1) check_follows(irq_rise[0], tic_index, {what, ": tic"});
    check(pps_rise.size() == 1 && pps_fall.size() == 1,
          $sformatf("%s: %0d PPS rises, %0d falls", what, pps_rise.size(), pps_fall.size()));
    if (pps_rise.size() == 1 && pps_fall.size() == 1) begin
      check_follows(pps_rise[0], pps_index, {what, ": PPS rise"});
      check_follows(pps_fall[0], pps_index + 40, {what, ": PPS fall"});
    end
    wr(REG_IRQ_ENABLE, 32'hFFFF);

    // Index on return: the count went on with element 0's samples. After a reset alone every
    // element is reset together, the count holds while all are in reset, and element 0's first
    // entry after the release is its restart mark, which makes it live and is not a sample.
    reset_elements('1, 60);
    wait_array_up();
    wait_samples(0, 200);
    anchor_array({what, ": back"});
    begin
      longint unsigned counted;
      counted = 0;
      for (longint unsigned e = old_edge; e < round_edge; e++) if (!smp_log[0][e].in_reset) counted++;
      counted--;
      // Up to two entries of element 0 that the head has not taken when its reset is seen are
      // discarded uncounted
      check(round_index <= old_index + counted && round_index + 2 >= old_index + counted,
              $sformatf("%s: index %0d on return, the count of element 0 gives %0d less 0 to 2 flushed", what,
                        round_index, old_index + counted));
      note($sformatf("%s: index %0d on return, element 0 had %0d samples since the anchor at %0d", what,
                     round_index, counted, old_index));
    end
    beam_segment({what, ": back"});
  endtask

  // The largest allowed step under a jammer switched on at full scale and a pulsed interferer under
  // the blanking threshold: no weight saturates, and beams, weights and gains stay bit-exact
  task automatic step_case();
    longint unsigned k_tic;
    longint unsigned now;
    bit [31:0] value;
    int w_re[];
    int w_im[];
    grd_array_src jam;
    grd_array_src pulse;
    real power[$];
    w_re = new[NP];
    w_im = new[NP];
    jam = agen.add_cw_jammer(45.0, 1.1e6, 250.0, 15.0);
    pulse = agen.add_pulse_jammer(35.0, -0.7e6, 60.0e-6, 4.0e-6, 160.0, 5.0);
    agen.set_loading(9.0, 0.5);
    jam.t_on = 1.0e9;
    enable("step: up");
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
    // Full scale from 8,000 rounds after the tic
    jam.t_on = (smp_next_due[0] + (real'(k_tic + 8000 - round_index) - 0.5) * smp_period[0]) * 1.0e-9;
    smp_resume();
    read_tb_now(now);
    start_all(k_tic - 1000, "step");
    wait_index(k_tic + 200);
    smp_pause();
    arr_rd(ARR_SNAP_POWER, value);
    amodel.power_sync = 1;
    amodel.power_sync_index = k_tic;
    amodel.power_sync_avg = value;
    arr_rd(ARR_SNAP_POWER_EXP, value);
    amodel.power_sync_exp = value[4:0];
    smp_resume();
    for (int m = 0; m < 6; m++) begin
      longint unsigned first;
      longint unsigned sum;
      wait_samples(0, 4000);
      smp_pause();
      first = fe.ports[0].written.size();
      run_array_models();
      sum = 0;
      for (int n = int'(first); n < fe.ports[0].written.size(); n++) begin
        int level_i;
        int level_q;
        level_i = 2 * int'(fe.ports[0].written[n].sample.i) - 15;
        level_q = 2 * int'(fe.ports[0].written[n].sample.q) - 15;
        sum += longint'(level_i * level_i + level_q * level_q);
      end
      power.push_back(real'(sum) / real'(fe.ports[0].written.size() - first));
      check_array_regs($sformatf("step, segment %0d", m), 0);
      smp_resume();
    end
    wait_index(k_tic + 32736 + 300);
    smp_pause();
    run_array_models();
    check_array_regs("step, second tic");
    check(amodel.weight_sat == 0, $sformatf("step: weight saturation 0x%h in the model", amodel.weight_sat));
    note($sformatf("step: beam 0 power per 4,000 samples %p (code levels squared)", power));
    check(power[$] < 1.26 * power[$-1] && power[$] > 0.79 * power[$-1],
          $sformatf("step: beam 0 power %0.2f after %0.2f, not settled", power[$], power[$-1]));
    smp_resume();
    stop_all("step");
    smp_pause();
    ring_consume();
    for (int ch = 0; ch < CHANNELS; ch++) compare_array_channel(ch, 0);
    smp_resume();
  endtask

  // Covariance banks read while windows complete: equal COV_SEQ before and after means one window
  task automatic covariance_case();
    int reads;
    int torn;
    enable("covariance: up");
    arr_wr(ARR_COV_WINDOW, 25);
    smp_resume();
    reads = 0;
    torn = 0;
    while (reads < 40 || torn < 10) begin
      bit [31:0] seq_before;
      bit [31:0] seq_after;
      bit [31:0] values[2 * ARR_MAX * (ARR_MAX + 1) / 2];
      arr_rd(ARR_COV_SEQ, seq_before);
      for (int i = 0; i < 2 * int'(amodel.num_pairs()); i++) arr_rd(ARR_COV + 12'(4 * i), values[i]);
      arr_rd(ARR_COV_SEQ, seq_after);
      if (seq_before != seq_after) begin
        torn++;
        continue;
      end
      smp_pause();
      feed_rounds(smp_edges[0]);
      if (seq_after == 0)
        for (int i = 0; i < 2 * int'(amodel.num_pairs()); i++)
          check(values[i] == 0, $sformatf("covariance: word %0d is 0x%h before the first window", i, values[i]));
      else if (!amodel.bank_history_re.exists(seq_after)) fail($sformatf("covariance: no window %0d in the model", seq_after));
      else
        for (int i = 0; i < int'(amodel.num_pairs()); i++) begin
          check(values[2*i] == 32'(amodel.bank_history_re[seq_after][i]) &&
                values[2*i+1] == 32'(amodel.bank_history_im[seq_after][i]),
                $sformatf("covariance window %0d pair %0d: 0x%h 0x%h, the model 0x%h 0x%h", seq_after, i,
                          values[2*i], values[2*i+1], 32'(amodel.bank_history_re[seq_after][i]),
                          32'(amodel.bank_history_im[seq_after][i])));
        end
      smp_resume();
      reads++;
      wait_samples(0, test_rng.range(5, 300));
    end
    note($sformatf("covariance: %0d reads checked, %0d met a swap", reads, torn));
  endtask

  // Core reset under traffic in array mode, with an access in the first cycle after it
  task automatic core_reset_case();
    bit [31:0] value;
    enable("core reset: up");
    smp_resume();
    wait_samples(0, 2000);
    first_cycle_access(32'hA5A5_0001);
    rd_expect(REG_ARRAY + 16'(ARR_CTRL), 32'h80, "ARRAY_CTRL after the core reset");
    rd_expect(REG_ARRAY + 16'(ARR_STATUS), 32'h0, "ARRAY_STATUS after the core reset");
    fe = new(NP);
    for (int ch = 0; ch < NC; ch++) begin
      runners[ch] = new(ch, image);
      got[ch].delete();
      run_settle[ch].delete();
    end
    cmds = new(NC);
    loop_model = new(NC);
    grd_chan_runner::shared_loop = loop_model;
    array_models();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    for (int s = 0; s < 8; s++) load_code(s, sats[s].code, image);
    setup_ring();
    array_channels(CHANNELS);
    for (int p = 0; p < NP; p++) begin
      wr(port_reg(p, REG_PORT_CTRL), PORT_DC);
      fe.ports[p].set_port_ctrl(PORT_DC);
    end
    // The elements' counts ran on through the core reset, so the array comes up at once
    enable("after the core reset");
    beam_segment("after the core reset");
    rd(REG_ARRAY + 16'(ARR_STATUS), value);
    check(value[1] == 0, "UNPAIRED after the core reset");
  endtask

  initial begin
    watchdog_cycles = 4_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "enable";
    #1;
    array_e2e_init();
    events_init();
    case (case_name)
      "enable": enable_case();
      "unpaired": unpaired_case();
      "extra_edge": extra_edge_case();
      "tic_reset": tic_case();
      "step": step_case();
      "covariance": covariance_case();
      "core_reset": core_reset_case();
      default: fail({"unknown case ", case_name});
    endcase
    finish_test();
  end
endmodule
