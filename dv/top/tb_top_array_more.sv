// Core resets in array mode with the array's state away from reset, an access to the array
// registers in the first cycle after each, and a refused write of EN while EN is set; the large
// build defines GRD_TOP_LARGE first
module tb_top_array_more;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_top_array.svh"

  localparam int CHANNELS = 2 * NP;
  localparam bit [31:0] PORT_DC = 32'h0000_0031;
  localparam int VICTIM = NP - 1;
  localparam int COV_ROUNDS = 700;
  localparam int LATENCY_SAMPLES = 3;

  string case_name;
  int unsigned downs;

  task automatic more_scene();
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
    void'(agen.add_noise_jammer(25.0, 120.0, 20.0));
    void'(agen.add_cw_jammer(20.0, 0.8e6, 250.0, 15.0));
    agen.random_mismatch(1.0, 10.0);
    agen.set_loading(6.0, 1.0);
  endtask

  task automatic more_init();
    bring_up();
    more_scene();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    setup_ring();
    array_channels(CHANNELS);
    for (int p = 0; p < NP; p++) begin
      wr(port_reg(p, REG_PORT_CTRL), PORT_DC);
      fe.ports[p].set_port_ctrl(PORT_DC);
    end
    wr(REG_IRQ_ENABLE, 32'hFFFF);
    downs = 0;
  endtask

  // Checks
  task automatic check_irq(int bit_index, bit expected, string what);
    bit [31:0] value;
    rd(REG_IRQ_STATUS, value);
    check(value[bit_index] == expected, $sformatf("%s: IRQ_STATUS bit %0d is %0d (0x%h)", what, bit_index,
                                                  value[bit_index], value));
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

  task automatic check_ports(bit up, string what);
    bit [31:0] value;
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_PORT_STATUS), value);
      check(value[0] == up, $sformatf("%s: port %0d status 0x%h", what, p, value));
    end
  endtask

  // Every register of the array window at its reset value. With en the array was enabled since,
  // so ARRAY_CTRL reads EN and ARRAY_STATUS is read without UP. A shadow weight written since is
  // given by written_offset and written_value.
  task automatic check_array_reset(bit en, string what, bit [11:0] written_offset = 12'hFFF,
                                   bit [31:0] written_value = 0);
    bit [11:0] zero[12] = '{ARR_FLAGS, ARR_DOWNS, ARR_PAIR_ERRORS, ARR_REFUSED, ARR_ARM, ARR_SNAP_INDEX_LO,
                            ARR_SNAP_INDEX_HI, ARR_SNAP_SEQ, ARR_SNAP_POWER, ARR_SNAP_POWER_EXP, ARR_COV_WINDOW,
                            ARR_COV_SEQ};
    rd_expect(REG_ARRAY + 16'(ARR_CTRL), en ? 32'h81 : 32'h80, {what, ": ARRAY_CTRL"});
    rd_expect(REG_ARRAY + 16'(ARR_STATUS), 0, {what, ": ARRAY_STATUS"}, en ? 32'hFFFF_FFFE : 32'hFFFF_FFFF);
    foreach (zero[i]) rd_expect(REG_ARRAY + 16'(zero[i]), 0, $sformatf("%s: array register 0x%h", what, zero[i]));
    for (int i = 0; i < int'(amodel.num_pairs()); i++) begin
      rd_expect(REG_ARRAY + 16'(ARR_COV + 12'(8 * i)), 0, $sformatf("%s: COV_RE %0d", what, i));
      rd_expect(REG_ARRAY + 16'(ARR_COV + 12'(8 * i + 4)), 0, $sformatf("%s: COV_IM %0d", what, i));
    end
    for (int j = 0; j < NP; j++) begin
      for (int k = 0; k < NP; k++) begin
        bit [31:0] expected;
        expected = (j == k) ? 32'h4000 : 32'h0;
        if (beam_reg(j, 12'(4 * k)) == written_offset) expected = written_value;
        rd_expect(REG_ARRAY + 16'(beam_reg(j, 12'(4 * k))), expected, $sformatf("%s: W_SHADOW %0d %0d", what, j, k));
        rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_SNAP_W + 12'(4 * k))), 0, $sformatf("%s: SNAP_W %0d %0d", what, j,
                                                                                       k));
      end
      rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_BEAM_CFG)), 32'(j) << 4, $sformatf("%s: BEAM_CFG %0d", what, j));
      rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_GAIN_STATUS)), 0, $sformatf("%s: GAIN_STATUS %0d", what, j));
      rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_SNAP_GAIN)), 0, $sformatf("%s: SNAP_GAIN %0d", what, j));
    end
  endtask

  // Channels
  task automatic start_all(longint unsigned target, string what);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      send(start_words(ch, target, 0.0), $sformatf("%s: START of channel %0d", what, ch));
      cmds.running[ch] = 1;
    end
  endtask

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

  task automatic compare_all(string what);
    ring_consume();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      compare_array_channel(ch, 0);
      check(got[ch].size() >= 2, $sformatf("%s: channel %0d has %0d records", what, ch, got[ch].size()));
    end
  endtask

  // Channels on every beam from the anchor, against the model
  task automatic beam_segment(string what, int samples = 6000);
    longint unsigned now;
    smp_resume();
    read_tb_now(now);
    start_all((now + 1500) & ~64'd3, what);
    wait_samples(0, samples);
    stop_all(what);
    smp_pause();
    run_array_models();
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

  task automatic reset_elements(bit [NP-1:0] which, int samples);
    for (int p = 0; p < NP; p++) if (which[p]) smp_rst_req[p] = 0;
    wait_samples(0, samples);
    for (int p = 0; p < NP; p++) if (which[p]) smp_rst_req[p] = 1;
    wait_samples(0, 4);
  endtask

  // Core reset with samples flowing, released with a read and a write presented in the first
  // cycle after it. Both must be taken at the first edge and answered OKAY, and the read must
  // return read_expected.
  task automatic core_reset_access(bit [15:0] read_addr, bit [31:0] read_expected, bit [15:0] write_addr,
                                   bit [31:0] write_data, string what);
    longint unsigned release_cycle;
    longint unsigned ar_cycle;
    longint unsigned aw_cycle;
    longint unsigned w_cycle;
    bit ar_done;
    bit aw_done;
    bit w_done;
    bit r_done;
    bit b_done;
    host_lock();
    rst_n <= 1'b0;
    repeat (40) @(posedge clk);
    check(s_awready !== 1'b1 && s_wready !== 1'b1 && s_arready !== 1'b1, {what, ": AXI slave ready in reset"});
    rst_n <= 1'b1;
    release_cycle = cycle;
    s_araddr <= read_addr;
    s_arvalid <= 1'b1;
    s_awaddr <= write_addr;
    s_awvalid <= 1'b1;
    s_wdata <= write_data;
    s_wstrb <= 4'hF;
    s_wvalid <= 1'b1;
    s_rready <= 1'b1;
    s_bready <= 1'b1;
    ar_done = 0;
    aw_done = 0;
    w_done = 0;
    r_done = 0;
    b_done = 0;
    while (!(ar_done && aw_done && w_done && r_done && b_done) && cycle < release_cycle + 50) begin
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
        w_cycle = cycle;
        s_wvalid <= 1'b0;
      end
      if (!r_done && s_rvalid) begin
        r_done = 1;
        check(s_rdata == read_expected && s_rresp == AXI_RESP_OKAY,
              $sformatf("%s: first-cycle read of 0x%h gave 0x%h resp %0d, expected 0x%h", what, read_addr, s_rdata,
                        s_rresp, read_expected));
        s_rready <= 1'b0;
      end
      if (!b_done && s_bvalid) begin
        b_done = 1;
        check(s_bresp == AXI_RESP_OKAY, $sformatf("%s: first-cycle write of 0x%h answered %0d", what, write_addr,
                                                  s_bresp));
        s_bready <= 1'b0;
      end
    end
    s_arvalid <= 1'b0;
    s_awvalid <= 1'b0;
    s_wvalid <= 1'b0;
    check(ar_done && aw_done && w_done && r_done && b_done, {what, ": first-cycle access not completed"});
    if (ar_done && aw_done && w_done)
      check(ar_cycle == release_cycle + 1 && aw_cycle == release_cycle + 1 && w_cycle == release_cycle + 1,
            $sformatf("%s: first-cycle transfer taken %0d (AR), %0d (AW), %0d (W) cycles after the release", what,
                      ar_cycle - release_cycle, aw_cycle - release_cycle, w_cycle - release_cycle));
    @(posedge clk);
    host_unlock();
  endtask

  // Fresh models after a core reset: the code RAM and the signal stay
  task automatic models_after_reset();
    fe = new(NP);
    cmds = new(NC);
    loop_model = new(NC);
    grd_chan_runner::shared_loop = loop_model;
    for (int ch = 0; ch < NC; ch++) begin
      runners[ch] = new(ch, image);
      got[ch].delete();
      run_settle[ch].delete();
    end
    array_models();
    downs = 0;
  endtask

  // Adaptive beams with automatic gain, a fixed beam on random weights, covariance windows, a
  // second arm pending and channels on every beam, then a core reset under that traffic with
  // BEAM_CFG read and EN written in its first cycle: everything of the array is back at reset
  // and the array comes up at once with every beam equal to its element. Then an element reset
  // alone with EN set, a refused write of EN, and a core reset that clears UNPAIRED.
  task automatic core_reset_case();
    longint unsigned k_tic;
    longint unsigned now;
    longint unsigned now_before;
    bit [31:0] value;
    bit [31:0] lo;
    bit [31:0] hi;
    bit moved;
    int w_re[];
    int w_im[];
    w_re = new[NP];
    w_im = new[NP];

    // State away from reset
    enable("core reset: up");
    k_tic = (round_index + 3000) & ~64'd3;
    array_tics(k_tic, 32736);
    wr(REG_TB_CTRL, 32'h10);
    arr_wr(ARR_COV_WINDOW, COV_ROUNDS);
    for (int k = 0; k < NP; k++) begin
      w_re[k] = test_rng.range(-9000, 9000);
      w_im[k] = test_rng.range(-9000, 9000);
    end
    w_re[0] = 16384;
    write_beam(0, w_re, w_im, beam_cfg_word(0, 0, 0, 0, 2));
    for (int j = 1; j < NP; j++) begin
      for (int k = 0; k < NP; k++) begin
        w_re[k] = (k == j) ? 16384 : 0;
        w_im[k] = 0;
      end
      write_beam(j, w_re, w_im, beam_cfg_word(1, j, 2, 1, 0));
    end
    arr_wr(ARR_ARM, (32'(1) << NP) - 1);
    smp_resume();
    start_all(k_tic - 1200, "core reset, before");
    wait_index(k_tic + 300);
    smp_pause();
    arr_rd(ARR_SNAP_POWER, value);
    amodel.power_sync = 1;
    amodel.power_sync_index = k_tic;
    amodel.power_sync_avg = value;
    arr_rd(ARR_SNAP_POWER_EXP, value);
    amodel.power_sync_exp = value[4:0];
    run_array_models();
    check_array_regs("core reset, commit tic");
    smp_resume();

    // A second commit armed for the next tic, which the reset must cancel
    for (int k = 0; k < NP; k++) begin
      w_re[k] = test_rng.range(-9000, 9000);
      w_im[k] = test_rng.range(-9000, 9000);
    end
    write_beam(0, w_re, w_im, beam_cfg_word(1, 0, 3, 1, 1));
    arr_wr(ARR_ARM, 32'h1);
    wait_samples(0, 6000);
    smp_pause();
    run_array_models();
    check_array_regs("core reset, before the reset", 0);
    check_covariance("core reset, before the reset");
    read_tb_now(now_before);
    settle_runs((now_before & ~64'hFF) - 512);
    compare_all("core reset, before the reset");
    // The test needs the state away from reset, so that the reset has something to clear
    moved = 0;
    for (int j = 1; j < NP; j++)
      for (int k = 0; k < NP; k++)
        if (amodel.wr[j][k] != ((j == k) ? (longint'(16384) <<< 16) : 0) || amodel.wi[j][k] != 0) moved = 1;
    check(moved, "testbench: the adaptive beams kept their identity weights");
    check(amodel.cov_seq > 0 && amodel.armed[0], $sformatf("testbench: COV_SEQ %0d, beam 0 armed %0d", amodel.cov_seq,
                                                           amodel.armed[0]));
    smp_resume();

    // Core reset with the channels running, EN written in its first cycle
    wait_samples(0, 300);
    // The read goes to another register, because the order of a read and a write of one address
    // presented together is not defined
    core_reset_access(REG_ARRAY + 16'(beam_reg(NP - 1, ARR_BEAM_CFG)), 32'(NP - 1) << 4, REG_ARRAY + 16'(ARR_CTRL),
                      32'h81, "first core reset");
    models_after_reset();
    void'(amodel.reg_write(ARR_CTRL, 32'h81, 0));
    void'(amodel_twin.reg_write(ARR_CTRL, 32'h81, 0));
    check_array_reset(1, "first core reset, right after");
    for (int ch = 0; ch < NC; ch++) rd_expect(ch_reg(ch, REG_CH_STATE), 0, "CH_STATE after the core reset", 32'h1);
    wait_array_up();
    wait_samples(0, 300);
    check_array(1, 0, "first core reset, enabled at once");
    check_ports(1, "first core reset, enabled at once");
    check_array_reset(1, "first core reset, array up");
    for (int p = 0; p < NP; p++) fe.ports[p].set_port_ctrl(0);
    setup_ring();
    array_channels(CHANNELS);
    anchor_array("first core reset");

    // Identity beams with no commit across a tic, whose snapshot holds identity weights
    k_tic = (round_index + 4000) & ~64'd3;
    array_tics(k_tic, 32736);
    wr(REG_TB_CTRL, 32'h10);
    smp_resume();
    read_tb_now(now);
    start_all((now + 1200) & ~64'd3, "first core reset, after");
    wait_index(k_tic + 3000);
    stop_all("first core reset, after");
    smp_pause();
    run_array_models();
    compare_all("first core reset, after");
    check_array_regs("first core reset, after", 0);
    arr_rd(ARR_SNAP_INDEX_LO, lo);
    arr_rd(ARR_SNAP_INDEX_HI, hi);
    check({hi, lo} == k_tic, $sformatf("first core reset: SNAP_INDEX %0d, the tic at %0d", {hi, lo}, k_tic));
    arr_expect(ARR_SNAP_SEQ, "first core reset: SNAP_SEQ");
    for (int j = 0; j < NP; j++) begin
      arr_expect(beam_reg(j, ARR_SNAP_GAIN), $sformatf("first core reset: SNAP_GAIN %0d", j), 32'h1F);
      for (int k = 0; k < NP; k++)
        rd_expect(REG_ARRAY + 16'(beam_reg(j, ARR_SNAP_W + 12'(4 * k))), (j == k) ? 32'h4000 : 32'h0,
                  $sformatf("first core reset: SNAP_W %0d %0d", j, k));
    end
    rd_expect(REG_ARRAY + 16'(ARR_COV_SEQ), 0, "first core reset: COV_SEQ");
    smp_resume();

    // One element reset alone with EN set: down, then unpaired
    wr(REG_IRQ_STATUS, 32'hFFFF);
    reset_elements(NP'(1) << VICTIM, 150);
    wait_samples(0, 300);
    downs += 2;
    check_array(0, 1, "element reset alone");
    check_irq(IRQ_ARRAY_DOWN, 1, "element reset alone");
    rd_expect(REG_ARRAY + 16'(ARR_DOWNS), downs, "element reset alone: ARRAY_DOWNS");

    // A write of EN while EN is already set is refused too, and PWR_SHIFT stays
    wr(REG_IRQ_STATUS, 32'hFFFF);
    arr_wr(ARR_CTRL, 32'h91, 1, 1);
    arr_expect(ARR_CTRL, "refused with EN set: ARRAY_CTRL");
    arr_expect(ARR_REFUSED, "refused with EN set: ARRAY_REFUSED");
    arr_expect(ARR_FLAGS, "refused with EN set: REFUSED", 32'h100);
    check_irq(IRQ_ARRAY_DOWN, 1, "refused with EN set");
    check_array(0, 1, "refused with EN set");

    // Core reset while unpaired: EN clear from the first cycle, a shadow written there
    core_reset_access(REG_ARRAY + 16'(ARR_CTRL), 32'h80, REG_ARRAY + 16'(beam_reg(0, 12'h4)), 32'h1234_5678,
                      "second core reset");
    models_after_reset();
    void'(amodel.reg_write(beam_reg(0, 12'h4), 32'h1234_5678, 0));
    void'(amodel_twin.reg_write(beam_reg(0, 12'h4), 32'h1234_5678, 0));
    check_array_reset(0, "second core reset", beam_reg(0, 12'h4), 32'h1234_5678);
    arr_wr(beam_reg(0, 12'h4), 32'h0);
    for (int p = 0; p < NP; p++) wait_port_up(p);
    check_array(0, 0, "second core reset, array off");

    // The element counts still differ by the lone reset, so every element is reset together before
    // the enable
    reset_elements('1, 60);
    for (int p = 0; p < NP; p++) wait_port_up(p);
    check_array(0, 0, "every element reset together");
    for (int p = 0; p < NP; p++) begin
      wr(port_reg(p, REG_PORT_CTRL), PORT_DC);
      fe.ports[p].set_port_ctrl(PORT_DC);
    end
    setup_ring();
    array_channels(CHANNELS);
    enable("second core reset");
    rd_expect(REG_ARRAY + 16'(ARR_DOWNS), 0, "second core reset: ARRAY_DOWNS");
    beam_segment("second core reset");
  endtask

  // Index of element 0's edge e from the last anchor, while the count runs on one per edge
  function automatic longint unsigned index_of(longint unsigned e);
    return round_index + (e - round_edge);
  endfunction

  function automatic longint unsigned edge_of(longint unsigned index);
    return round_edge + (index - round_index);
  endfunction

  // A tic or PPS edge comes after the sample before its index is captured, within the time base's
  // latency and slack samples either way
  task automatic check_follows(longint unsigned event_cycle, longint unsigned index, int slack, string what);
    longint unsigned lo;
    longint unsigned hi;
    lo = smp_log[0][edge_of(index - 1 - longint'(slack))].core_cycle;
    hi = smp_log[0][edge_of(index - 1 + longint'(slack))].core_cycle +
         longint'($ceil(LATENCY_SAMPLES * SMP_PERIOD / CORE_PERIOD));
    if (event_cycle <= lo || event_cycle > hi)
      fail($sformatf("%s at cycle %0d, expected in (%0d, %0d]", what, event_cycle, lo, hi));
  endtask

  // Tic and PPS at given indexes; only the tic interrupt is enabled, so that irq rises are tics
  task automatic arm_tic_pps(longint unsigned tic_index, longint unsigned pps_index);
    tic_at(tic_index);
    wr(REG_PPS_NEXT_LO, pps_index[31:0]);
    wr(REG_PPS_NEXT_HI, pps_index[63:32]);
    wr(REG_PPS_WIDTH, 40);
    wr(REG_TB_CTRL, 32'h30);
    irq_rise.delete();
    pps_rise.delete();
    pps_fall.delete();
    wr(REG_IRQ_STATUS, 32'hFFFF);
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_TIC);
  endtask

  task automatic check_tic_pps(longint unsigned tic_index, longint unsigned pps_index, bit [31:0] tic_before, int slack,
                               string what);
    rd_expect(REG_TIC_COUNT, tic_before + 1, {what, ": TIC_COUNT"});
    check(irq_rise.size() == 1, $sformatf("%s: %0d tic interrupts", what, irq_rise.size()));
    if (irq_rise.size() == 1) check_follows(irq_rise[0], tic_index, slack, {what, ": tic"});
    check(pps_rise.size() == 1 && pps_fall.size() == 1,
          $sformatf("%s: %0d PPS rises, %0d falls", what, pps_rise.size(), pps_fall.size()));
    if (pps_rise.size() == 1 && pps_fall.size() == 1) begin
      check_follows(pps_rise[0], pps_index, slack, {what, ": PPS rise"});
      check_follows(pps_fall[0], pps_index + 40, slack, {what, ": PPS fall"});
    end
    wr(REG_TB_CTRL, 32'h0);
    wr(REG_IRQ_ENABLE, 32'hFFFF);
  endtask

  // A tic and a PPS edge due while the array is enabled, and again while it is disabled: both
  // follow element 0's sample count, the first round takes the count's index exactly, and after the
  // disable every port comes back within one sample of it
  task automatic enable_tic_case();
    longint unsigned w[NP];
    longint unsigned event_edge;
    longint unsigned tic_index;
    longint unsigned pps_index;
    longint unsigned expected;
    longint unsigned old_index;
    longint unsigned old_edge;
    bit [31:0] tic_before;

    // Array off: port 0's index against element 0's edges
    smp_pause();
    read_write_indexes(32'h0, w);
    round_edge = smp_edges[0];
    round_index = w[0];
    smp_resume();

    // The enable, and then the disable, a few samples before a tic and a PPS edge
    for (int m = 0; m < 2; m++) begin
      string what;
      what = (m == 0) ? "enable" : "disable";
      smp_pause();
      event_edge = smp_edges[0] + 200;
      tic_index = (index_of(event_edge) + 7) & ~64'd3;
      pps_index = index_of(event_edge) + 5;
      rd(REG_TIC_COUNT, tic_before);
      arm_tic_pps(tic_index, pps_index);
      smp_resume();
      wait (smp_edges[0] >= event_edge);
      arr_wr(ARR_CTRL, (m == 0) ? 32'h81 : 32'h80);
      wait (smp_edges[0] >= edge_of(pps_index + 100));
      check_tic_pps(tic_index, pps_index, tic_before, m, what);
      if (m == 0) begin
        wait_array_up();
        old_index = round_index;
        old_edge = round_edge;
        anchor_array("enabled");
        expected = old_index + (round_edge - old_edge);
        check(round_index == expected, $sformatf("enable: index %0d at the anchor, element 0's count gives %0d",
                                                 round_index, expected));
        smp_resume();
      end else begin
        wait_samples(0, 300);
        check_array(0, 0, "disabled");
        check_ports(1, "disabled");
        smp_pause();
        read_write_indexes(32'h0, w);
        expected = index_of(smp_edges[0]);
        for (int p = 0; p < NP; p++)
          check(w[p] + 1 >= expected && w[p] <= expected + 1,
                $sformatf("disable: port %0d at index %0d, element 0's count gives %0d", p, w[p], expected));
        smp_resume();
      end
    end
    rd_expect(REG_ARRAY + 16'(ARR_DOWNS), 0, "enable and disable: ARRAY_DOWNS");
  endtask

  initial begin
    watchdog_cycles = 4_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "core_reset";
    #1;
    array_e2e_init();
    more_init();
    case (case_name)
      "core_reset": core_reset_case();
      "enable_tic": enable_tic_case();
      default: fail({"unknown case ", case_name});
    endcase
    finish_test();
  end
endmodule
