// Cases of the acquisition tests at the top

class grd_top_acq_cases extends grd_top_acq_checks;


  // A search hands off to channel 5, which pulls in through FLL and PLL and tracks. The code runs
  // at 2.046 Mchip/s (two decimated samples a chip) so that the loop updates come every 4,096
  // samples.
  task case_handoff(bit reacquire);
    loop_design_t d;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    longint unsigned done_cycle;
    int k;
    add_loop_sat(0, '{port: 0, slot: 0, len: 256, boc_ratio: 0, boc_cos: 0, rho: 0.0625, doppler: 1.37 * BIN_HZ,
                       doppler_dot: 0.0, data_epochs: 0}, 1.0);
    // Updates come every 4,096 samples, so the PLL gets B T = 0.1 to settle within some 30 of them
    d = default_design(256.0 / 0.0625, sample_rate());
    d.pll_bw = 0.1 * sample_rate() / (256.0 / 0.0625);
    setup_loop_channel(5, 0, loop_cfg(5, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0)), d);
    anchor_loop_ports();

    r = acq_request(0, 0, 256, 1, 2, 0, 3, 2, anchor_w[0] + 1000);
    r.handoff_en = 1;
    r.handoff_ch = 5;
    acq_write_request(r);
    acq_go(r, "search for channel 5", hit);
    consume_loop();
    acq_wait_done(2_000_000, "search for channel 5", done_cycle);
    acq_expect(r, lgen[0].code, hit, "search for channel 5", res);
    if (res == null) return;
    acq_check_record(r, res, "search for channel 5", started, words);
    acq_check_time(r, done_cycle, "search for channel 5", 200);
    if (!started) begin
      fail("no START accepted for channel 5");
      return;
    end
    runners[5].add_cmd(words, to_chan_cfg(cfgs[5]));
    cmds.running[5] = 1;

    wait_samples(0, reacquire ? 100_000 : 240_000);
    if (reacquire) begin
      lose_and_reacquire();
      return;
    end
    check_all_records();
    k = handover_record(5);
    note($sformatf("channel 5: FLL handed over after record %0d", k));
    check(k > 0 && k <= 30, $sformatf("channel 5: FLL handed over after record %0d", k));
    check_lock(5, 15, 0.05, 0.05, "hand-off from acquisition");
  endtask

  // The satellite jumps in code phase and Doppler, as after a blockage, so channel 5 loses it.
  // The host stops the channel and serves the reacquisition with a search that hands off to it.
  task lose_and_reacquire();
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    bit [31:0] value;
    longint unsigned done_cycle;
    longint unsigned now;
    longint unsigned restart;
    int k;
    int first;
    begin
      real t;
      real old_freq;
      t = (smp_next_due[0] - smp_pause_total) * 1.0e-9;
      old_freq = lgen[0].carr_freq;
      // Same phase at the jump, new slope: the carrier stays continuous
      lgen[0].carr_freq = old_freq + 0.55 * BIN_HZ;
      lgen[0].carr_phase0 -= 0.55 * BIN_HZ * t;
      lgen[0].code_phase0 += 97.3 - LOOP_AID_RATIO * 0.55 * BIN_HZ * t;
    end
    wait_samples(0, 40_000);

    read_tb_now(now);
    send(make_cmd(OP_STOP, 5, 0, 0, 0, 0, 0, 0, 0), "STOP of channel 5 after the loss");
    runners[5].stop_valid = 1;
    runners[5].stop_block = (now >> 8) + 1;
    run_settle[5].push_back(256 * ((now >> 8) - 3));
    cmds.running[5] = 0;
    wait_samples(0, 2000);
    rd(ch_reg(5, REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_HOST, $sformatf("channel 5 CH_STATE 0x%h after STOP", value));

    r = acq_request(0, 0, 256, 1, 2, 1, 2, 2, port_index(0) + 500);
    r.handoff_en = 1;
    r.handoff_ch = 5;
    acq_write_request(r);
    acq_go(r, "reacquisition of channel 5", hit);
    check(hit, "reacquisition of channel 5: the cached spectra of the first search were not reused");
    acq_wait_done(2_000_000, "reacquisition of channel 5", done_cycle);
    acq_expect(r, lgen[0].code, hit, "reacquisition of channel 5", res);
    if (res == null) return;
    acq_check_record(r, res, "reacquisition of channel 5", started, words);
    if (!started) begin
      fail("no START accepted for the reacquisition of channel 5");
      return;
    end
    restart = {words[3], words[2]};
    runners[5].add_cmd(words, to_chan_cfg(cfgs[5]));
    cmds.running[5] = 1;

    wait_samples(0, 200_000);
    check_all_records();
    k = handover_after(5, restart, first);
    note($sformatf("channel 5: FLL handed over %0d records after the reacquisition START", k - first));
    check(first >= 0 && k > first && k - first <= 30, $sformatf("channel 5: no FLL hand-over after the reacquisition (record %0d)", k));
    check_lock(5, 15, 0.05, 0.05, "reacquisition");
  endtask

  // Records meeting a full and a disabled ring are dropped and counted; ACQ_DONE and
  // ACQ_RECORDS still count them
  task case_ring_full();
    grd_sat sat;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    bit [31:0] value;
    longint unsigned done_cycle;
    sat = gen.add_sat(0, 2, 256, 1.0, 1.0 * BIN_HZ);
    load_code(2, sat.code, image);
    anchor_loop_ports();

    for (int n = 0; n < 4; n++) begin
      string what;
      what = $sformatf("search %0d", n);
      // Search 1 meets a full ring (RPTR one record ahead of WPTR), search 2 a disabled ring
      if (n == 1) wr(ring_reg(RING_ACQ, REG_RING_RPTR), 32'(acq_ring.next(acq_ring.rptr)));
      if (n == 2) begin
        wr(ring_reg(RING_ACQ, REG_RING_RPTR), 32'(acq_ring.rptr));
        wr(ring_reg(RING_ACQ, REG_RING_CTRL), 32'(ACQ_RING_LOG2) << 8);
      end
      if (n == 3) wr(ring_reg(RING_ACQ, REG_RING_CTRL), (32'(ACQ_RING_LOG2) << 8) | 32'h1);
      if (n == 1) begin
        rd(ring_reg(RING_ACQ, REG_RING_STATUS), value);
        check(value[1], $sformatf("ring not FULL with RPTR one record ahead (RING_STATUS 0x%h)", value));
      end
      r = acq_request(0, 2, 256, 2, 1, 0, 2, 0, port_index(0) + 500);
      acq_write_request(r);
      acq_go(r, what, hit);
      acq_wait_done(2_000_000, what, done_cycle);
      rd(REG_ACQ_RECORDS, value);
      check(value == acq_records, $sformatf("%s: ACQ_RECORDS %0d, expected %0d", what, value, acq_records));
      repeat (200) @(posedge clk);
      rd(ring_reg(RING_ACQ, REG_RING_DROPS), value);
      check(value == ((n == 0) ? 0 : (n == 1) ? 1 : 2), $sformatf("%s: RING_DROPS %0d", what, value));
      if (n == 0 || n == 3) begin
        acq_expect(r, sat.code, hit, what, res);
        if (res != null) acq_check_record(r, res, what, started, words);
      end else begin
        bit [31:0] wptr;
        rd(ring_reg(RING_ACQ, REG_RING_WPTR), wptr);
        check(64'(wptr) == acq_ring.rptr, $sformatf("%s: WPTR moved to 0x%h on a dropped record", what, wptr));
        acq_expect(r, sat.code, hit, what, res);
      end
    end
  endtask

  // A reset of port 1's sample domain during its capture ends the search with PORT; port 0 is
  // searched meanwhile, and port 1 is searched again once it is back
  task case_port_reset();
    grd_sat sat0;
    grd_sat sat1;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    bit [31:0] value;
    longint unsigned done_cycle;
    longint unsigned reset_edge;
    sat0 = gen.add_sat(0, 2, 256, 1.0, 1.0 * BIN_HZ);
    sat1 = gen.add_sat(1, 3, 256, 1.0, 2.0 * BIN_HZ);
    load_code(2, sat0.code, image);
    load_code(3, sat1.code, image);
    anchor_loop_ports();

    r = acq_request(1, 3, 256, 2, 1, 1, 2, 0, port_index(1) + 300);
    acq_write_request(r);
    acq_go(r, "port 1 reset during its capture", hit);
    wait_samples(1, 300 + int'(acq_model.capture_span(r) / 2));
    reset_edge = smp_edges[1];
    smp_rst_req[1] = 0;
    acq_wait_done(20_000, "port 1 reset during its capture", done_cycle);
    acq_wait_record();
    if (acq_got.size() != 0) begin
      grd_acq_rec got;
      grd_acq_result cut;
      string difference;
      got = acq_got.pop_front();
      cut = new();
      cut.status = ACQ_PORT;
      cut.cache_hit = hit;
      difference = got.diff(acq_model.record(r, cut, 0, 0, REJ_NONE));
      if (difference != "") fail($sformatf("port 1 reset: record (got/expected):%s", difference));
    end else begin
      fail("port 1 reset: no record");
    end
    // The cache state after a cut search is not specified, so it is flushed
    wr(REG_ACQ_CMD, 32'h4);
    acq_model.flush();

    // Port 0 while port 1 is held in reset
    r = acq_request(0, 2, 256, 2, 1, 0, 2, 0, port_index(0) + 300);
    acq_write_request(r);
    acq_go(r, "port 0 while port 1 is in reset", hit);
    acq_wait_done(2_000_000, "port 0 while port 1 is in reset", done_cycle);
    acq_expect(r, sat0.code, hit, "port 0 while port 1 is in reset", res);
    if (res != null) acq_check_record(r, res, "port 0 while port 1 is in reset", started, words);

    smp_rst_req[1] = 1;
    wait_port_up(1);
    reanchor_port(1, reset_edge);
    r = acq_request(1, 3, 256, 2, 1, 1, 2, 0, port_index(1) + 300);
    acq_write_request(r);
    acq_go(r, "port 1 after its reset", hit);
    acq_wait_done(2_000_000, "port 1 after its reset", done_cycle);
    acq_expect(r, sat1.code, hit, "port 1 after its reset", res);
    if (res != null) acq_check_record(r, res, "port 1 after its reset", started, words);
    rd(REG_ACQ_STATUS, value);
    check(value[0] == 0, $sformatf("ACQ_STATUS 0x%h: still busy", value));
  endtask

  // Search time of a GPS C/A-like search against the formula
  task case_timing();
    grd_sat sat;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    longint unsigned done_cycle;
    sat = gen.add_sat(0, 4, 1023, 0.25, 1.5 * BIN_HZ);
    load_code(4, sat.code, image);
    anchor_loop_ports();
    r = acq_request(0, 4, 1023, 2, 1, 1, 2, 1, port_index(0) + 300);
    acq_write_request(r);
    acq_go(r, "C/A-like search", hit);
    acq_wait_done(3_000_000, "C/A-like search", done_cycle);
    acq_expect(r, sat.code, hit, "C/A-like search", res);
    if (res == null) return;
    acq_check_record(r, res, "C/A-like search", started, words);
    acq_check_time(r, done_cycle, "C/A-like search");
  endtask

  // The acquisition ring of 64 slots wraps three times while the host reads every record and
  // frees them in bursts of 1 to 63. Full searches fill the slots on either side of each wrap
  // and every sixteenth slot. The others are ended by ABORT before their START or early in the
  // capture, which gives a record within a few thousand cycles. The cache state after an ABORT
  // is not specified, so it is flushed.
  task case_ring_wrap();
    grd_sat sat;
    int holds[5] = '{1, 3, 63, 8, 30};
    int hold_next;
    int unread;
    int searches;
    bit thresh_expected;
    bit [31:0] value;
    int burst_count;
    int thresh_count;
    int full_count;
    sat = gen.add_sat(0, 2, 256, 1.0, 1.0 * BIN_HZ);
    load_code(2, sat.code, image);
    anchor_loop_ports();
    acq_ring.thresh = 32 * ACQ_REC_BYTES;
    wr(ring_reg(RING_ACQ, REG_RING_THRESH), acq_ring.thresh);
    hold_next = 0;
    unread = 0;
    searches = 0;
    thresh_expected = 0;
    thresh_count = 0;
    full_count = 0;

    for (int n = 0; n < WRAP_RECORDS; n++) begin
      string what;
      bit full_search;
      bit in_capture;
      bit hit;
      bit [1:0] resp;
      bit [31:0] wptr;
      longint unsigned done_cycle;
      grd_acq_req r;
      grd_acq_result res;
      grd_acq_rec got_rec;
      string difference;
      full_search = (n % 64) <= 1 || (n % 64) >= 62 || n % 16 == 8;
      in_capture = n % 2 == 1;
      if (full_search) what = $sformatf("record %0d (search)", n);
      else if (in_capture) what = $sformatf("record %0d (ABORT in the capture)", n);
      else what = $sformatf("record %0d (ABORT before START)", n);
      acq_wait_idle(what);

      if (full_search) begin
        r = acq_request(0, 2, 256, 2, 1, n % 2, 1 + n % 2, 0, port_index(0) + 200);
        acq_write_request(r);
        acq_go(r, what, hit);
        acq_wait_done(2_000_000, what, done_cycle);
        acq_expect(r, sat.code, hit, what, res);
        if (res == null) return;
        check(res.detect, $sformatf("testbench: %s finds no signal in the model", what));
        searches++;
      end else begin
        r = acq_request(0, 2, 256, 2, 1, 0, 1, 0, port_index(0) + (in_capture ? 200 : 4000));
        acq_write_request(r);
        acq_go(r, what, hit);
        if (in_capture) wait_samples(0, 600);
        axil_write(REG_ACQ_CMD, 32'h2, resp);
        check(resp == AXI_RESP_OKAY, $sformatf("%s: ABORT answered %0d", what, resp));
        acq_wait_done(40_000, what, done_cycle);
        res = new();
        res.status = ACQ_ABORT;
        res.cache_hit = hit;
      end

      acq_take(what, got_rec, wptr);
      if (got_rec == null) return;
      difference = got_rec.diff(acq_model.record(r, res, 0, 0, REJ_NONE));
      if (difference != "") fail($sformatf("%s: record (got/expected):%s", what, difference));
      rd(REG_ACQ_STATUS, value);
      check(value[7:4] == 4'(res.status), $sformatf("%s: ACQ_STATUS 0x%h, last status %0d expected", what, value,
                                                    res.status));

      // Threshold cause and FULL as the advance left them
      thresh_expected = thresh_expected || acq_ring.thresh_hit(64'(wptr));
      rd(REG_IRQ_STATUS, value);
      check(value[IRQ_ACQ_RING] == thresh_expected,
            $sformatf("%s: IRQ_ACQ_RING %0d with a fill of %0d bytes after WPTR 0x%h", what, value[IRQ_ACQ_RING],
                      acq_ring.fill(64'(wptr)), wptr));
      if (value[IRQ_ACQ_RING]) begin
        wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_RING);
        thresh_count++;
      end
      thresh_expected = 0;
      rd(ring_reg(RING_ACQ, REG_RING_STATUS), value);
      check(value[1] == acq_ring.full_at(64'(wptr)), $sformatf("%s: RING_STATUS 0x%h with %0d records unread", what,
                                                               value, acq_ring.fill(64'(wptr)) / ACQ_REC_BYTES));
      if (value[1]) full_count++;

      if (!full_search) begin
        acq_wait_idle(what);
        axil_write(REG_ACQ_CMD, 32'h4, resp);
        check(resp == AXI_RESP_OKAY, $sformatf("%s: FLUSH answered %0d", what, resp));
        acq_model.flush();
      end

      unread++;
      if (unread >= holds[hold_next]) begin
        acq_release();
        unread = 0;
        hold_next = (hold_next + 1) % 5;
      end
    end
    acq_release();
    note($sformatf("%0d records, %0d of them full searches, WPTR wrapped %0d times, %0d threshold interrupts, FULL seen %0d times",
                   WRAP_RECORDS, searches, WRAP_RECORDS * ACQ_REC_BYTES >> ACQ_RING_LOG2, thresh_count, full_count));
    check(thresh_count > 0 && full_count > 0, "testbench: the ring never reached its threshold or FULL");

    rd(ring_reg(RING_ACQ, REG_RING_DROPS), value);
    check(value == 0, $sformatf("RING_DROPS %0d", value));
    rd(REG_ACQ_RECORDS, value);
    check(value == WRAP_RECORDS, $sformatf("ACQ_RECORDS %0d, expected %0d", value, WRAP_RECORDS));
    burst_count = 0;
    foreach (mem_bursts[k]) begin
      bit [31:0] expected_addr;
      if (mem_bursts[k].id != 4'(RING_ACQ)) continue;
      expected_addr = acq_ring.addr_of(64'(burst_count * ACQ_REC_BYTES) & (acq_ring.size() - 1));
      check(mem_bursts[k].addr == expected_addr && mem_bursts[k].beats == ACQ_BEATS,
            $sformatf("acquisition burst %0d at 0x%08h with %0d beats, expected 0x%08h with %0d", burst_count,
                      mem_bursts[k].addr, mem_bursts[k].beats, expected_addr, ACQ_BEATS));
      burst_count++;
    end
    check(burst_count == WRAP_RECORDS, $sformatf("%0d acquisition bursts for %0d records", burst_count, WRAP_RECORDS));
  endtask

  // Reacquisition requests raised by losses of lock of channels started off the satellite.
  // Channels 1 and 2 stop while REACQ_EN is clear, so their requests are left to the host.
  // Channels 3 to 7 stop while REACQ_EN is set and a host search waits for its START: four are
  // queued and the fifth is dropped. REACQ_EN is then cleared and the host search aborted, and
  // the queue must hold its four entries, also through a loss of channel 1 that is not queued.
  // Setting REACQ_EN serves the entries in order, each searched with its own port, code slot,
  // LEN and BOC fields (the registers and the shadows hold decoys) and handed off to its channel.
  task case_reacq_queue();
    loop_design_t d;
    grd_tb_cfg_t lost;
    grd_tb_cfg_t tracked;
    grd_tb_cfg_t decoy;
    grd_acq_req regs_req;
    grd_acq_req go_req;
    grd_acq_result res;
    grd_acq_rec got_rec;
    bit decoy_code[];
    bit hit;
    bit [1:0] resp;
    bit [31:0] value;
    longint unsigned base;
    longint unsigned start_min;
    string difference;
    real samples;

    add_loop_sat(0, '{port: 0, slot: 0, len: 256, boc_ratio: 0, boc_cos: 0, rho: 0.125, doppler: 1.37 * BIN_HZ,
                       doppler_dot: 0.0, data_epochs: 0}, 0.5);
    decoy_code = new[300];
    foreach (decoy_code[b]) decoy_code[b] = test_rng.chance(50);
    load_code(7, decoy_code, image);

    // Code lock is out of reach on noise, so a channel stops after 16 dumps (LOSS_LIMIT 1)
    samples = 256.0 / 0.125;
    d = default_design(samples, sample_rate());
    begin
      bit [31:0] words[LOOP_PROFILE_WORDS];
      design_profile(d, samples, sample_rate(), words);
      words[14] = lock0_word(2, 2, 60, 90, 4);
      words[15] = lock1_word(65, 60);
      write_profile(0, words);
    end
    lost = loop_cfg(0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    lost.code_ofs[7] = -512;
    lost.loop[2] = loop2_word(int'(100.0 * $log10(sample_rate() / samples)), 1);
    tracked = lost;
    tracked.loop[2][31:24] = 0;
    decoy = default_cfg(1, 7, 300);
    for (int ch = 1; ch <= 7; ch++) use_channel(ch, lost);

    // Search settings from the registers, decoys in the fields that the entries give
    reacq_queue = new();
    regs_req = acq_request(1, 7, 300, 0, 1, 1, 1, 2, 0);
    regs_req.boc_ratio = 1;
    regs_req.boc_cos = 1;
    regs_req.handoff_ch = 9;
    acq_write_request(regs_req);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_REACQ) | (32'(1) << IRQ_ACQ_DONE));
    anchor_loop_ports();
    consume_loop();

    // Losses while REACQ_EN is clear
    base = (anchor_w[0] + 1000) & ~64'd3;
    for (int k = 0; k < 2; k++) start_lost(HOST_CHANNELS[k], base + 64'(k * STAGGER));
    for (int k = 0; k < 2; k++)
      expect_request(HOST_CHANNELS[k], REACQ_HOST, 0, $sformatf("loss of channel %0d with REACQ_EN clear",
                                                                HOST_CHANNELS[k]));

    // Five losses while REACQ_EN is set and a host search waits for its START
    wr(REG_ACQ_CTRL, 32'h2);
    void'(acq_regs.write(12'hA00, 32'h2));
    reacq_queue.set_enable(1);
    // The host search is BPSK, because BOC decoys at one sample a chip would be refused, and the
    // decoys go back into ACQ_CODE once it has been taken
    go_req = regs_req.copy();
    go_req.boc_ratio = 0;
    go_req.boc_cos = 0;
    go_req.start = port_index(1) + 150_000;
    acq_write_request(go_req);
    acq_go(go_req, "host search", hit);
    void'(acq_regs.read(12'hA0C, value));
    value[20:16] = 5'(regs_req.boc_ratio);
    value[21] = regs_req.boc_cos;
    wr(16'h0A0C, value);
    void'(acq_regs.write(12'hA0C, value));
    base = (port_index(0) + 1000) & ~64'd3;
    for (int k = 0; k < 5; k++) start_lost(QUEUE_CHANNELS[k], base + 64'(k * STAGGER));
    wait_samples(0, 1000 + 4 * STAGGER + 4096);
    for (int k = 0; k < 5; k++) begin
      write_shadow(QUEUE_CHANNELS[k], decoy);
      cmds.shadow[QUEUE_CHANNELS[k]] = to_shadow(decoy);
    end
    for (int k = 0; k < 5; k++)
      expect_request(QUEUE_CHANNELS[k], (k < ACQ_REACQ_DEPTH) ? REACQ_QUEUED : REACQ_DROPPED, 1,
                     $sformatf("loss of channel %0d during the host search", QUEUE_CHANNELS[k]));

    // REACQ_EN cleared and the host search aborted: the entries wait
    wr(REG_ACQ_CTRL, 32'h0);
    void'(acq_regs.write(12'hA00, 32'h0));
    reacq_queue.set_enable(0);
    axil_write(REG_ACQ_CMD, 32'h2, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("ABORT of the host search answered %0d", resp));
    wait_cause(IRQ_ACQ_DONE, 40_000, "ABORT of the host search");
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
    acq_wait_record();
    if (acq_got.size() == 0) begin
      fail("no record of the aborted host search");
      return;
    end
    got_rec = acq_got.pop_front();
    res = new();
    res.status = ACQ_ABORT;
    res.cache_hit = hit;
    difference = got_rec.diff(acq_model.record(go_req, res, 0, 0, REJ_NONE));
    if (difference != "") fail($sformatf("aborted host search: record (got/expected):%s", difference));
    acq_wait_idle("aborted host search");
    axil_write(REG_ACQ_CMD, 32'h4, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("FLUSH answered %0d", resp));
    acq_model.flush();
    repeat (20_000) @(posedge clk);
    rd(REG_ACQ_STATUS, value);
    check(!value[0] && int'(value[18:16]) == reacq_queue.queued(),
          $sformatf("ACQ_STATUS 0x%h with REACQ_EN clear, expected idle with %0d queued", value, reacq_queue.queued()));
    acq_ring_read();
    check(acq_got.size() == 0, $sformatf("%0d acquisition records with REACQ_EN clear", acq_got.size()));
    start_lost(1, (port_index(0) + 1000) & ~64'd3);
    expect_request(1, REACQ_HOST, 0, "second loss of channel 1, queue full and REACQ_EN clear");

    // The host restores the shadows of the queued channels for the hand-off, then sets REACQ_EN
    for (int k = 0; k < ACQ_REACQ_DEPTH; k++) begin
      write_shadow(QUEUE_CHANNELS[k], tracked);
      cmds.shadow[QUEUE_CHANNELS[k]] = to_shadow(tracked);
      cfgs[QUEUE_CHANNELS[k]] = tracked;
    end
    start_min = port_index(0);
    wr(REG_ACQ_CTRL, 32'h3);
    void'(acq_regs.write(12'hA00, 32'h3));
    reacq_queue.set_enable(1);

    for (int k = 0; k < ACQ_REACQ_DEPTH; k++) begin
      acq_reacq_t e;
      grd_acq_req r;
      grd_cmd_words_t words;
      bit started;
      string what;
      int ch;
      if (!reacq_queue.take(0, e)) begin
        fail("testbench: the queue model has no entry to serve");
        return;
      end
      ch = int'(e.ch);
      what = $sformatf("reacquisition %0d (channel %0d)", k, ch);
      check(ch == QUEUE_CHANNELS[k], $sformatf("testbench: the queue model serves channel %0d as entry %0d", ch, k));

      // Count while the entry's capture runs
      wait_samples(0, 2000);
      rd(REG_ACQ_STATUS, value);
      check(value[0] && int'(value[18:16]) == reacq_queue.queued(),
            $sformatf("%s: ACQ_STATUS 0x%h during the capture, expected busy with %0d queued", what, value,
                      reacq_queue.queued()));

      wait_cause(IRQ_ACQ_DONE, 2_000_000, what);
      rd(REG_IRQ_STATUS, value);
      check(!value[IRQ_REACQ], $sformatf("%s: IRQ_STATUS 0x%h", what, value));
      wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
      acq_wait_record();
      if (acq_got.size() == 0) begin
        fail($sformatf("%s: no record", what));
        return;
      end

      // START is the write index plus 16 when the entry was taken, after the last capture ended
      check(acq_got[0].start >= start_min && acq_got[0].start <= port_index(0) + 16,
            $sformatf("%s: START %0d outside %0d to %0d", what, acq_got[0].start, start_min, port_index(0) + 16));
      r = grd_acq_reacq_queue::serve(acq_regs, e, acq_got[0].start - 16);
      check(acq_model.check(r, 1, r.start - 16) == ACQ_DONE, $sformatf("testbench: the model refuses %s", what));
      hit = acq_model.lookup(r);
      acq_expect(r, lgen[0].code, hit, what, res);
      if (res == null) return;
      acq_check_record(r, res, what, started, words);
      if (!started) begin
        fail($sformatf("%s: no START accepted", what));
        continue;
      end
      runners[ch].add_cmd(words, to_chan_cfg(cfgs[ch]));
      cmds.running[ch] = 1;
      start_min = r.start + acq_model.capture_span(r) + 16;
    end

    // The handed-off channels run on without further requests
    wait_samples(0, 30_000);
    check_all_records();
    for (int k = 0; k < 5; k++) begin
      rd(ch_reg(QUEUE_CHANNELS[k], REG_CH_STATE), value);
      check(value[0] == runners[QUEUE_CHANNELS[k]].running, $sformatf("channel %0d CH_STATE 0x%h, the model running %0d",
                                                                QUEUE_CHANNELS[k], value,
                                                                runners[QUEUE_CHANNELS[k]].running));
    end
    rd(REG_IRQ_STATUS, value);
    check(!value[IRQ_REACQ] && !value[IRQ_ACQ_DONE], $sformatf("IRQ_STATUS 0x%h at the end", value));
    rd(REG_ACQ_STATUS, value);
    check(!value[0] && value[18:16] == 0, $sformatf("ACQ_STATUS 0x%h at the end", value));
    rd(REG_ACQ_REACQ_DROPS, value);
    check(value == reacq_queue.drops, $sformatf("ACQ_REACQ_DROPS %0d, expected %0d", value, reacq_queue.drops));
    rd(REG_ACQ_RECORDS, value);
    check(value == 1 + ACQ_REACQ_DEPTH, $sformatf("ACQ_RECORDS %0d, expected %0d", value, 1 + ACQ_REACQ_DEPTH));
  endtask

  // A bump-jumping channel started off its BOCs(1,1) satellite sees noise, its counters reach
  // BJ_THR and it jumps. With RJ_LIMIT 1 the next false lock is a failed re-jump, and the
  // channel stops with LOCK (LOSS_LIMIT is 0, so no loss of lock can stop it first). With
  // REACQ_EN set its request is taken at once, but the registers still give two samples a chip,
  // so it is refused with status BOC: a record, a refusal count, no search and no START. The host
  // then searches at four samples a chip by GO, which hands off to the channel with the
  // conventional shadow that the host wrote after the first START.
  task case_reacq_rejump();
    localparam int CH = 6;
    loop_design_t d;
    grd_tb_cfg_t lost;
    grd_tb_cfg_t tracked;
    grd_acq_req regs_req;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    acq_reacq_t e;
    bit decoy_code[];
    bit [31:0] profile[LOOP_PROFILE_WORDS];
    bit [31:0] value;
    bit started;
    bit hit;
    longint unsigned done_cycle;
    longint unsigned stop_index;
    longint unsigned start_lo;
    int jumps;
    int stops;
    bit rejump_stop;
    real samples;

    add_loop_sat(0, '{port: 0, slot: 0, len: 256, boc_ratio: 2, boc_cos: 0, rho: 0.03125, doppler: 1.37 * BIN_HZ,
                       doppler_dot: 0.0, data_epochs: 0}, 1.0);
    decoy_code = new[300];
    foreach (decoy_code[b]) decoy_code[b] = test_rng.chance(50);
    load_code(7, decoy_code, image);

    samples = 256.0 / 0.03125;
    d = default_design(samples, sample_rate());
    d.pll_bw = 0.1 * sample_rate() / samples;
    d.bj_thr = 2;
    design_profile(d, samples, sample_rate(), profile);
    profile[14] = lock0_word(2, 2, 60, 90, 4);
    profile[15] = lock1_word(65, 60) | (32'd1 << 24);
    write_profile(0, profile);
    lost = loop_cfg(CH, 0, TRACK_BJ, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    lost.code_ofs[7] = -512;
    lost.sc_ofs[7] = -1024;
    lost.loop[2] = loop2_word(int'(100.0 * $log10(sample_rate() / samples)), 0);
    tracked = loop_cfg(CH, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    tracked.code_ofs[7] = -512;
    tracked.sc_ofs[7] = -1024;
    tracked.loop[2] = lost.loop[2];
    use_channel(CH, lost);

    // Search settings from the registers, decoys in the fields that the entry gives
    reacq_queue = new();
    regs_req = acq_request(1, 7, 300, 1, 2, 0, 3, 2, 0);
    regs_req.boc_ratio = 1;
    regs_req.boc_cos = 1;
    regs_req.handoff_ch = 9;
    regs_req.handoff_en = 1;
    acq_write_request(regs_req);
    wr(REG_ACQ_CTRL, 32'h3);
    void'(acq_regs.write(12'hA00, 32'h3));
    reacq_queue.set_enable(1);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_REACQ) | (32'(1) << IRQ_ACQ_DONE));
    anchor_loop_ports();
    consume_loop();

    // The shadow is read when the START takes effect, so the hand-off shadow is written after it
    start_lost(CH, (anchor_w[0] + 1000) & ~64'd3);
    wait_samples(0, 2000);
    cfgs[CH] = tracked;
    write_shadow(CH, tracked);
    cmds.shadow[CH] = to_shadow(tracked);

    // The stop, as the model has it
    start_lo = port_index(0);
    wait_cause(IRQ_REACQ, 12_000_000, "stop after failed re-jumps");
    check_all_records();
    jumps = 0;
    rejump_stop = 0;
    foreach (runners[CH].dumps[k]) begin
      grd_dump_rec rec;
      rec = new();
      rec.from_rec(runners[CH].record(k));
      if (rec.loop.lock_beat[67]) jumps++;
      rejump_stop = rec.loop.lock_beat[64] && !rec.loop.lock_beat[65];
    end
    stops = int'(lock_stops(CH));
    note($sformatf("channel %0d: %0d dumps, %0d re-jumps, %0d stops in the model", CH, runners[CH].dumps.size(), jumps,
                   stops));
    check(stops == 1 && jumps >= 1 && rejump_stop && !runners[CH].running,
          $sformatf("channel %0d: the model has %0d stops after %0d re-jumps, the last for failed re-jumps %0d", CH,
                    stops, jumps, rejump_stop));
    rd(ch_reg(CH, REG_CH_STATE), value);
    check(!value[0] && value[3:1] == 3'(STOP_LOCK), $sformatf("CH_STATE 0x%h, expected stopped with LOCK", value));
    stop_index = runners[CH].dumps[runners[CH].dumps.size()-1].index;
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_REACQ], $sformatf("IRQ_STATUS 0x%h at the stop", value));
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_REACQ);
    e = '0;
    e.ch = CH_W'(CH);
    e.port = lost.port;
    e.code_slot = lost.code_slot;
    e.code_len = lost.len;
    e.boc_ratio = lost.boc_ratio;
    e.boc_cos = lost.boc_cos;
    check(reacq_queue.request(e) == REACQ_QUEUED && reacq_queue.take(0, e), "testbench: the queue model takes no entry");
    cmds.running[CH] = 0;
    cmds.queue[CH].delete();
    cmds.newest_valid[CH] = 0;

    // The entry is refused: its record, the refusal count, and the channel left stopped
    // The refusal takes a few cycles, so IRQ_ACQ_DONE can come while IRQ_REACQ still holds the
    // interrupt line, and is read from IRQ_STATUS
    wait_cause(IRQ_ACQ_DONE, 200_000, "refused reacquisition after failed re-jumps");
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
    acq_records++;
    acq_wait_record();
    if (acq_got.size() == 0) begin
      fail("refused reacquisition after failed re-jumps: no record");
      return;
    end
    begin
      grd_acq_rec got_rec;
      grd_acq_rec expected;
      string difference;
      got_rec = acq_got.pop_front();
      note($sformatf("record START %0d, status %0d, dump of the stop at %0d", got_rec.start, got_rec.status,
                     stop_index));
      check(got_rec.start >= stop_index && got_rec.start <= port_index(0) + 16,
            $sformatf("record START %0d outside %0d to %0d", got_rec.start, stop_index, port_index(0) + 16));
      r = grd_acq_reacq_queue::serve(acq_regs, e, got_rec.start - 16);
      check(acq_model.check(r, 1, r.start - 16) == ACQ_BOC, "testbench: the model does not refuse the entry as BOC");
      res = new();
      res.status = ACQ_BOC;
      expected = acq_model.record(r, res, 0, 0, REJ_NONE);
      difference = got_rec.diff(expected);
      if (difference != "") fail($sformatf("refused reacquisition: record (got/expected):%s", difference));
    end
    rd(REG_ACQ_STATUS, value);
    check(!value[0] && value[7:4] == 4'(ACQ_BOC) && value[11:8] == 4'(ACQ_DONE),
          $sformatf("ACQ_STATUS 0x%h after the refused entry", value));
    rd(REG_ACQ_REFUSED, value);
    check(value == 1, $sformatf("ACQ_REFUSED %0d after the refused entry, expected 1", value));
    wait_samples(0, 40_000);
    check_all_records();
    rd(ch_reg(CH, REG_CH_STATE), value);
    check(!value[0] && !runners[CH].running, $sformatf("CH_STATE 0x%h after the refused entry", value));
    rd(REG_ACQ_RECORDS, value);
    check(value == 1, $sformatf("ACQ_RECORDS %0d after the refused entry, expected 1", value));

    // The host's search at four samples a chip and its hand-off
    r = acq_request(0, 0, 256, 2, 2, 0, 3, 2, port_index(0) + 300);
    r.boc_ratio = 2;
    r.boc_cos = 0;
    r.handoff_en = 1;
    r.handoff_ch = CH;
    acq_write_request(r);
    acq_go(r, "search after the refused entry", hit);
    acq_wait_done(4_000_000, "search after the refused entry", done_cycle);
    acq_expect(r, lgen[0].code, hit, "search after the refused entry", res);
    if (res == null) return;
    check(res.detect, "testbench: the model detects no signal in the search after the refused entry");
    acq_check_record(r, res, "search after the refused entry", started, words);
    if (!started) begin
      fail("search after the refused entry: no START accepted");
      return;
    end
    runners[CH].add_cmd(words, to_chan_cfg(cfgs[CH]));
    cmds.running[CH] = 1;

    // The channel runs again on the satellite, and no further request comes
    wait_samples(0, 120_000);
    check_all_records();
    rd(ch_reg(CH, REG_CH_STATE), value);
    check(value[0] && runners[CH].running, $sformatf("CH_STATE 0x%h after the hand-off, the model running %0d", value,
                                                     runners[CH].running));
    rd(REG_IRQ_STATUS, value);
    check(!value[IRQ_REACQ], $sformatf("IRQ_STATUS 0x%h: a second request", value));
    rd(REG_ACQ_RECORDS, value);
    check(value == 2, $sformatf("ACQ_RECORDS %0d, expected 2", value));
  endtask

  // BPSK or BOC(1,1) satellites at 45, 55 and 60 dB-Hz on port 0, each searched with the register
  // defaults and handed off to its own channel. The hand-off START lies on the signal in code and
  // carrier, every channel's records match the model, and the 55 and 60 dB-Hz channels, whose
  // 256-chip codes give short updates, pull in and track. The 45 dB-Hz satellite has a 1,023-chip
  // code, so that one search finds it, and its loops are not checked for lock. BPSK runs at
  // 2.046 Mchip/s (two decimated samples a chip). BOC(1,1) runs at 1.023 Mchip/s, because with two
  // samples a chip a main peak between two samples looks like its side lobes.
  task case_strong(bit boc);
    real levels[3] = '{45.0, 55.0, 60.0};
    int lens[3] = '{1023, 256, 256};
    real dopplers[3] = '{0.62, 1.37, -1.12};
    int channels[3] = '{1, 2, 3};
    loop_design_t d;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    longint unsigned done_cycle;
    real rho;
    int spc_log2;

    rho = boc ? 0.03125 : 0.0625;
    spc_log2 = boc ? 2 : 1;
    for (int s = 0; s < 3; s++) begin
      real amp;
      real samples;
      amp = $sqrt(2.0 * gen.noise_sigma[0] * gen.noise_sigma[0] * $pow(10.0, levels[s] / 10.0) / sample_rate());
      add_loop_sat(s, '{port: 0, slot: s, len: lens[s], boc_ratio: boc ? 2 : 0, boc_cos: 0, rho: rho,
                        doppler: dopplers[s] * BIN_HZ, doppler_dot: 0.0, data_epochs: 0}, amp);
      samples = real'(lens[s]) / rho;
      d = boc ? boc_design(samples, sample_rate()) : default_design(samples, sample_rate());
      d.pll_bw = 0.1 * sample_rate() / samples;
      // The frequency discriminator is noisy over an eighth of a millisecond at these levels, so
      // the hand-over waits for fewer quiet updates against a wider threshold
      d.fll_thr = 5000;
      d.fll_count = 6;
      setup_loop_channel(channels[s], s, loop_cfg(channels[s], s, TRACK_CONV, CTRL_SCALAR, 64, 0,
                                                  loop_word0(s, 1, 0, 0, 0, 0, 0, 0)), d);
    end
    anchor_loop_ports();
    consume_loop();

    for (int s = 0; s < 3; s++) begin
      string what;
      real code_err;
      real carr_err;
      real carr_limit;
      longint unsigned target;
      what = $sformatf("%s at %0.0f dB-Hz", boc ? "BOC(1,1)" : "BPSK", levels[s]);
      r = acq_request(0, s, lens[s], spc_log2, 3, -2, 4, 1, port_index(0) + 1000);
      r.boc_ratio = boc ? 2 : 0;
      r.handoff_en = 1;
      r.handoff_ch = channels[s];
      acq_write_request(r);
      acq_go(r, what, hit);
      acq_wait_done(4_000_000, what, done_cycle);
      acq_expect(r, lgen[s].code, hit, what, res);
      if (res == null) return;
      note($sformatf("%s: largest block exponent %0d, clips %0d/%0d/%0d, %0d band cells", what,
                     acq_model.exponent_max, acq_model.data_clips, acq_model.sum_clips, acq_model.inverse_clips,
                     res.band_cells));
      check(acq_model.data_clips == 0 && acq_model.sum_clips == 0 && acq_model.inverse_clips == 0,
            $sformatf("%s: the model clips", what));
      check(res.detect, $sformatf("%s: not detected", what));
      if (boc) check(res.side_made && res.side_ok, $sformatf("%s: side-peak test made %0d, passed %0d", what,
                                                             res.side_made, res.side_ok));
      acq_check_record(r, res, what, started, words);
      acq_check_time(r, done_cycle, what, 200);
      if (!started) begin
        fail($sformatf("%s: no START accepted", what));
        continue;
      end

      // The START against the signal: code within one and a half decimated samples, as the unit
      // tests check the best peak, and carrier within one fine step (half a bin) or a quarter of
      // the inverse coherent time, whichever is wider, because noise moves the best cell between
      // close hypotheses
      target = {words[3], words[2]};
      code_err = wrap(real'(words[13][31:16]) + real'({words[13][15:0], words[12]}) / TWO_48 - true_code(s, target),
                      real'(lens[s]));
      carr_err = signed48(words[4] | (64'(words[5]) << 32)) / TWO_48 - true_carr_rate(s, target);
      note($sformatf("%s: START code %0.3f chip and carrier %0.1f Hz off the signal", what, code_err,
                     carr_err * sample_rate()));
      carr_limit = BIN_HZ / 2.0;
      if (rho * sample_rate() / real'(4 * lens[s]) > carr_limit) carr_limit = rho * sample_rate() / real'(4 * lens[s]);
      check(real_abs(code_err) <= 0.75, $sformatf("%s: START code phase %0.3f chip off", what, code_err));
      check(real_abs(carr_err * sample_rate()) <= carr_limit, $sformatf("%s: START carrier %0.1f Hz off, limit %0.1f Hz",
                                                                         what, carr_err * sample_rate(), carr_limit));
      runners[channels[s]].add_cmd(words, to_chan_cfg(cfgs[channels[s]]));
      cmds.running[channels[s]] = 1;
    end

    wait_samples(0, boc ? 320_000 : 200_000);
    check_all_records();
    for (int s = 1; s < 3; s++) begin
      int k;
      k = handover_record(channels[s]);
      note($sformatf("channel %0d: FLL handed over after record %0d", channels[s], k));
      check(k > 0 && k <= 30, $sformatf("channel %0d: FLL handed over after record %0d", channels[s], k));
      // A BOC(1,1) main peak is a third of a chip wide, a side peak half a chip away
      check_lock(channels[s], 15, 0.05, boc ? 0.15 : 0.05, $sformatf("hand-off at %0.0f dB-Hz", levels[s]));
    end
  endtask

  // A core reset while a host search waits for its START and three reacquisition entries wait
  // behind it: no record, an empty queue, the registers at their reset values and the cache
  // invalid. Setting REACQ_EN again serves nothing, and a host search after the reset runs.
  task case_reacq_reset();
    localparam int FIRST = 3;
    localparam int COUNT = 3;
    loop_design_t d;
    grd_tb_cfg_t lost;
    grd_acq_req regs_req;
    grd_acq_req go_req;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    bit [31:0] value;
    longint unsigned base;
    longint unsigned done_cycle;
    real samples;

    add_loop_sat(0, '{port: 0, slot: 0, len: 256, boc_ratio: 0, boc_cos: 0, rho: 0.125, doppler: 1.37 * BIN_HZ,
                       doppler_dot: 0.0, data_epochs: 0}, 0.5);
    samples = 256.0 / 0.125;
    d = default_design(samples, sample_rate());
    begin
      bit [31:0] profile[LOOP_PROFILE_WORDS];
      design_profile(d, samples, sample_rate(), profile);
      profile[14] = lock0_word(2, 2, 60, 90, 4);
      profile[15] = lock1_word(65, 60);
      write_profile(0, profile);
    end
    lost = loop_cfg(0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    lost.code_ofs[7] = -512;
    lost.loop[2] = loop2_word(int'(100.0 * $log10(sample_rate() / samples)), 1);
    for (int k = 0; k < COUNT; k++) use_channel(FIRST + k, lost);

    reacq_queue = new();
    regs_req = acq_request(0, 0, 256, 0, 1, 1, 2, 1, 0);
    acq_write_request(regs_req);
    wr(REG_ACQ_CTRL, 32'h2);
    void'(acq_regs.write(12'hA00, 32'h2));
    reacq_queue.set_enable(1);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_REACQ) | (32'(1) << IRQ_ACQ_DONE));
    anchor_loop_ports();
    consume_loop();

    // The host search waits far ahead while the channels lose lock and queue their requests
    go_req = regs_req.copy();
    go_req.start = port_index(0) + 200_000;
    acq_write_request(go_req);
    acq_go(go_req, "host search", hit);
    base = (port_index(0) + 1000) & ~64'd3;
    for (int k = 0; k < COUNT; k++) start_lost(FIRST + k, base + 64'(k * 2048));
    for (int k = 0; k < COUNT; k++)
      expect_request(FIRST + k, REACQ_QUEUED, 1, $sformatf("loss of channel %0d", FIRST + k));
    rd(REG_ACQ_STATUS, value);
    check(value[0] && int'(value[18:16]) == COUNT, $sformatf("ACQ_STATUS 0x%h before the reset, expected busy with %0d queued",
                                                            value, COUNT));

    // Core reset, with an access in its first cycle
    stop_consuming = 1;
    first_cycle_access(32'h5EED_ACC0);
    reacq_queue.reset();
    acq_model.flush();
    acq_regs.reset();
    models_after_core_reset();
    acq_got.delete();
    acq_seen = 0;
    for (int p = 0; p < NP; p++) wait_port_up(p);
    rd(REG_ACQ_STATUS, value);
    check(value == 0, $sformatf("ACQ_STATUS 0x%h after the core reset", value));
    rd(REG_ACQ_CTRL, value);
    check(value == 0, $sformatf("ACQ_CTRL 0x%h after the core reset", value));
    rd(REG_ACQ_RECORDS, value);
    check(value == 0, $sformatf("ACQ_RECORDS %0d after the core reset", value));
    rd(REG_ACQ_REACQ_DROPS, value);
    check(value == 0, $sformatf("ACQ_REACQ_DROPS %0d after the core reset", value));
    for (int k = 0; k < COUNT; k++) begin
      rd(ch_reg(FIRST + k, REG_CH_STATE), value);
      check(!value[0], $sformatf("channel %0d CH_STATE 0x%h after the core reset", FIRST + k, value));
    end

    // REACQ_EN again: the emptied queue serves nothing
    acq_ring_setup(1);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_REACQ) | (32'(1) << IRQ_ACQ_DONE));
    wr(REG_ACQ_CTRL, 32'h2);
    void'(acq_regs.write(12'hA00, 32'h2));
    reacq_queue.set_enable(1);
    repeat (20_000) @(posedge clk);
    rd(REG_ACQ_STATUS, value);
    check(value == 0, $sformatf("ACQ_STATUS 0x%h with REACQ_EN set after the reset", value));
    rd(REG_IRQ_STATUS, value);
    check(value == 0, $sformatf("IRQ_STATUS 0x%h with REACQ_EN set after the reset", value));
    acq_ring_read();
    check(acq_got.size() == 0, $sformatf("%0d acquisition records after the reset", acq_got.size()));

    // A host search after the reset misses the cache and runs to its record
    anchor_loop_ports();
    r = acq_request(0, 0, 256, 0, 1, 1, 2, 1, port_index(0) + 500);
    acq_write_request(r);
    acq_go(r, "search after the core reset", hit);
    check(!hit, "testbench: the cache model survived the core reset");
    acq_wait_done(2_000_000, "search after the core reset", done_cycle);
    acq_expect(r, lgen[0].code, hit, "search after the core reset", res);
    if (res == null) return;
    acq_check_record(r, res, "search after the core reset", started, words);
    rd(REG_ACQ_RECORDS, value);
    check(value == 1, $sformatf("ACQ_RECORDS %0d after the search, expected 1", value));
  endtask

  // A GO that reaches the engine in the cycle in which it would take a reacquisition entry goes
  // first, and the entry waits. The take follows the record of an ABORT by the pipeline's fixed
  // drain, so the host writes ABORT and then GO a set number of cycles later. The first trial
  // measures the ABORT's record time and the next 15 move the GO one cycle a trial across it,
  // with the AXI4-Lite host's random skews off. Before the take the GO is refused as BUSY, after
  // it the entry's search is under way and the GO is refused again, so exactly one trial, the GO
  // in the cycle of the take, is accepted. Four channels that lose lock refill the queue for each
  // round.
  task case_reacq_go();
    localparam int FIRST = 1;
    localparam int COUNT = 4;
    localparam int ROUNDS = 8;
    localparam int TRIALS = 16;
    loop_design_t d;
    grd_tb_cfg_t lost;
    grd_acq_req regs_req;
    grd_acq_req running;
    acq_reacq_t e;
    bit [1:0] resp;
    bit [31:0] value;
    bit hit;
    int accepted;
    longint unsigned accepted_x;
    int trial;
    int refused;
    longint unsigned x_first;
    real samples;

    add_loop_sat(0, '{port: 0, slot: 0, len: 256, boc_ratio: 0, boc_cos: 0, rho: 0.125, doppler: 1.37 * BIN_HZ,
                       doppler_dot: 0.0, data_epochs: 0}, 0.5);
    samples = 256.0 / 0.125;
    d = default_design(samples, sample_rate());
    begin
      bit [31:0] profile[LOOP_PROFILE_WORDS];
      design_profile(d, samples, sample_rate(), profile);
      profile[14] = lock0_word(2, 2, 60, 90, 4);
      profile[15] = lock1_word(65, 60);
      write_profile(0, profile);
    end
    lost = loop_cfg(0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    lost.code_ofs[7] = -512;
    lost.loop[2] = loop2_word(int'(100.0 * $log10(sample_rate() / samples)), 1);
    for (int k = 0; k < COUNT; k++) use_channel(FIRST + k, lost);

    // Dump records are not checked here, and reading them would move the host's writes
    wr(ring_reg(RING_DUMP, REG_RING_CTRL), 32'h0);
    reacq_queue = new();
    regs_req = acq_request(0, 0, 256, 0, 1, 1, 2, 1, 0);
    acq_write_request(regs_req);
    wr(REG_ACQ_CTRL, 32'h2);
    void'(acq_regs.write(12'hA00, 32'h2));
    reacq_queue.set_enable(1);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, 32'(1) << IRQ_ACQ_DONE);
    anchor_loop_ports();
    host_max_skew = 0;
    host_max_resp_wait = 0;

    accepted = 0;
    accepted_x = 0;
    trial = 0;
    refused = 0;
    x_first = 0;
    for (int round = 0; round < ROUNDS && trial < TRIALS; round++) begin
      longint unsigned base;
      longint unsigned limit;

      // A host search that waits, and four entries behind it
      running = regs_req.copy();
      running.start = port_index(0) + 150_000;
      acq_write_request(running);
      acq_go(running, $sformatf("host search of round %0d", round), hit);
      // The channels' dumps end on the satellite's code epochs, so their STARTs lie two epochs
      // apart to keep their stops in order
      base = (port_index(0) + 500) & ~64'd3;
      for (int k = 0; k < COUNT; k++) start_lost(FIRST + k, base + 64'(k * 4096));
      limit = cycle + 3_000_000;
      do begin
        repeat (4000) @(posedge clk);
        rd(REG_ACQ_STATUS, value);
      end while (int'(value[18:16]) < COUNT && cycle < limit);
      check(value[0] && int'(value[18:16]) == COUNT, $sformatf("round %0d: ACQ_STATUS 0x%h, expected %0d queued", round,
                                                              value, COUNT));
      for (int k = 0; k < COUNT; k++) begin
        e = '0;
        e.ch = CH_W'(FIRST + k);
        e.port = lost.port;
        e.code_slot = lost.code_slot;
        e.code_len = lost.len;
        e.boc_ratio = lost.boc_ratio;
        e.boc_cos = lost.boc_cos;
        void'(reacq_queue.request(e));
        cmds.running[FIRST+k] = 0;
        cmds.queue[FIRST+k].delete();
        cmds.newest_valid[FIRST+k] = 0;
      end

      while (reacq_queue.queued() != 0 && trial < TRIALS) begin
        longint unsigned a0;
        longint unsigned x;
        longint unsigned go_cycle;
        int unsigned seen;
        string what;
        x = (trial == 0) ? 64'(2 * FFT_N + 64 + 40) : x_first + 64'(trial - 1);
        what = $sformatf("trial %0d (GO %0d cycles after ABORT)", trial, x);
        seen = irq_rise.size();
        @(posedge clk);
        a0 = cycle;
        axil_write(REG_ACQ_CMD, 32'h2, resp);
        check(resp == AXI_RESP_OKAY, $sformatf("%s: ABORT answered %0d", what, resp));
        while (cycle < a0 + x) @(posedge clk);
        go_cycle = cycle;
        axil_write(REG_ACQ_CMD, 32'h1, resp);
        while (irq_rise.size() == seen && cycle < a0 + 64'(8 * FFT_N)) @(posedge clk);
        if (irq_rise.size() == seen) begin
          fail($sformatf("%s: no ACQ_DONE after the ABORT", what));
          return;
        end
        note($sformatf("%s: record interrupt %0d cycles after the ABORT write, GO written at %0d, answered %0d", what,
                       irq_rise[seen] - a0, go_cycle - a0, resp));
        if (trial == 0) x_first = irq_rise[seen] - a0 - 12;
        wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
        check_abort_record(running, what);

        if (resp == AXI_RESP_OKAY) begin
          // The GO went first: its search runs and the entry still waits
          accepted++;
          accepted_x = x;
          running = regs_req.copy();
          running.start = acq_regs.request().start;
          hit = acq_model.lookup(running);
          rd(REG_ACQ_STATUS, value);
          check(value[0] && int'(value[18:16]) == reacq_queue.queued(),
                $sformatf("%s: ACQ_STATUS 0x%h after the GO, expected busy with %0d queued", what, value,
                          reacq_queue.queued()));
        end else begin
          refused++;
          if (!reacq_queue.take(0, e)) begin
            fail("testbench: the queue model has no entry");
            return;
          end
          running = grd_acq_reacq_queue::serve(acq_regs, e, 0);
          rd(REG_ACQ_STATUS, value);
          check(value[0] && int'(value[18:16]) == reacq_queue.queued(),
                $sformatf("%s: ACQ_STATUS 0x%h after the take, expected busy with %0d queued", what, value,
                          reacq_queue.queued()));
        end
        trial++;
      end

      // End the round idle: the search under way is aborted, and so are the entries left
      while (1) begin
        int unsigned seen;
        seen = irq_rise.size();
        axil_write(REG_ACQ_CMD, 32'h2, resp);
        check(resp == AXI_RESP_OKAY, $sformatf("ABORT at the end of round %0d answered %0d", round, resp));
        while (irq_rise.size() == seen) @(posedge clk);
        wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
        check_abort_record(running, $sformatf("end of round %0d", round));
        repeat (20) @(posedge clk);
        if (!reacq_queue.take(0, e)) break;
        running = grd_acq_reacq_queue::serve(acq_regs, e, 0);
      end
      acq_wait_idle($sformatf("end of round %0d", round));
    end

    note($sformatf("%0d of %0d GO writes accepted, the last %0d cycles after its ABORT", accepted, trial - 1, accepted_x));
    check(accepted == 1, $sformatf("%0d GO writes accepted in %0d trials across the take, expected exactly one", accepted,
                                   trial - 1));
    rd(REG_ACQ_STATUS, value);
    check(!value[0] && value[18:16] == 0, $sformatf("ACQ_STATUS 0x%h at the end", value));
    rd(12'hA48, value);
    check(value == 32'(refused), $sformatf("ACQ_REFUSED %0d, expected %0d refused GO writes", value, refused));
    host_max_skew = 2;
    host_max_resp_wait = 3;
  endtask

  // The record of an aborted search. The cache state after a cut search is not specified, so the
  // record's cache-hit flag is not compared; an entry's START is the write index when it was taken.
  task check_abort_record(grd_acq_req r, string what);
    grd_acq_rec got_rec;
    grd_acq_rec expected;
    grd_acq_result res;
    string difference;
    acq_wait_record();
    if (acq_got.size() == 0) begin
      fail($sformatf("%s: no record", what));
      return;
    end
    got_rec = acq_got.pop_front();
    if (r.reacq) r.start = got_rec.start;
    res = new();
    res.status = ACQ_ABORT;
    res.cache_hit = got_rec.flags[ACQ_FLAG_CACHE_HIT];
    expected = acq_model.record(r, res, 0, 0, REJ_NONE);
    difference = got_rec.diff(expected);
    if (difference != "") fail($sformatf("%s: record (got/expected):%s", what, difference));
  endtask

  // Coherent sums over several code periods: a C/A-like code at four samples a chip with COH 2
  // needs eight code segments, so segments 4 to 7 are recomputed in every group; the same request
  // again reuses the cached segments 0 to 3. A short code with COH 3 and NONCOH 2 then adds
  // coherent sums in power. Records and search times are checked against the model.
  task case_coherent();
    grd_sat sat_long;
    grd_sat sat_short;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit started;
    bit hit;
    longint unsigned done_cycle;
    sat_long = gen.add_sat(0, 4, 1023, 0.25, 1.0 * BIN_HZ);
    sat_short = gen.add_sat(0, 2, 256, 0.5, -1.0 * BIN_HZ);
    load_code(4, sat_long.code, image);
    load_code(2, sat_short.code, image);
    anchor_loop_ports();

    for (int n = 0; n < 2; n++) begin
      string what;
      what = (n == 0) ? "COH 2 over eight segments" : "COH 2 again from the cache";
      r = acq_request(0, 4, 1023, 2, 1, 0, 2, 0, port_index(0) + 300);
      r.coh = 2;
      acq_write_request(r);
      acq_go(r, what, hit);
      check(hit == (n == 1), $sformatf("testbench: %s: cache hit %0d in the model", what, hit));
      acq_wait_done(4_000_000, what, done_cycle);
      acq_expect(r, sat_long.code, hit, what, res);
      if (res == null) return;
      acq_check_record(r, res, what, started, words);
      acq_check_time(r, done_cycle, what);
    end

    r = acq_request(0, 2, 256, 1, 2, -2, 3, 1, port_index(0) + 300);
    r.coh = 3;
    acq_write_request(r);
    acq_go(r, "COH 3 and NONCOH 2", hit);
    acq_wait_done(2_000_000, "COH 3 and NONCOH 2", done_cycle);
    acq_expect(r, sat_short.code, hit, "COH 3 and NONCOH 2", res);
    if (res == null) return;
    acq_check_record(r, res, "COH 3 and NONCOH 2", started, words);
    acq_check_time(r, done_cycle, "COH 3 and NONCOH 2");
  endtask

  // A BOC(1,1) GO at two samples a chip, with hand-off to channel 5: SLVERR, REFUSE and ACQ_REFUSED
  // give BOC, and no search, record, interrupt or START follows. The same code at four samples a chip
  // right after it is searched and recorded as the model says.
  task case_boc_rule();
    grd_sat sat;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    bit [1:0] resp;
    bit [31:0] value;
    bit [31:0] wptr;
    bit started;
    bit hit;
    longint unsigned done_cycle;
    int unsigned irqs;
    sat = gen.add_sat(0, 4, 1023, 0.25, 1.5 * BIN_HZ, 2, 0);
    load_code(4, sat.code, image);
    anchor_loop_ports();

    r = acq_request(0, 4, 1023, 1, 1, 1, 2, 1, port_index(0) + 300);
    r.boc_ratio = 2;
    r.handoff_en = 1;
    r.handoff_ch = 5;
    acq_write_request(r);
    wr(REG_ACQ_CTRL, 32'h1);
    check(acq_model.check(r, 1, port_index(0)) == ACQ_BOC, "testbench: the model does not refuse BOC(1,1) at two samples a chip");
    rd(ring_reg(RING_ACQ, REG_RING_WPTR), wptr);
    irqs = irq_rise.size();
    axil_write(REG_ACQ_CMD, 32'h1, resp);
    check(resp == AXI_RESP_SLVERR, $sformatf("BOC(1,1) at two samples a chip: GO answered %0d", resp));
    rd(REG_ACQ_STATUS, value);
    check(!value[0] && value[11:8] == 4'(ACQ_BOC),
          $sformatf("BOC(1,1) at two samples a chip: ACQ_STATUS 0x%h, expected idle with REFUSE %0d", value, ACQ_BOC));
    rd(REG_ACQ_REFUSED, value);
    check(value == 1, $sformatf("BOC(1,1) at two samples a chip: ACQ_REFUSED %0d", value));

    // Long enough for a search's capture, so a search that had started would show
    wait_samples(0, 8 * acq_model.capture_span(r) + 2000);
    rd(REG_ACQ_STATUS, value);
    check(!value[0], $sformatf("ACQ_STATUS 0x%h after the refused GO", value));
    rd(REG_ACQ_RECORDS, value);
    check(value == 0, $sformatf("ACQ_RECORDS %0d after the refused GO", value));
    rd(REG_ACQ_CYCLES, value);
    check(value == 0, $sformatf("ACQ_CYCLES %0d after the refused GO", value));
    rd(ring_reg(RING_ACQ, REG_RING_WPTR), value);
    check(value == wptr, $sformatf("acquisition ring WPTR moved from 0x%h to 0x%h", wptr, value));
    check(irq_rise.size() == irqs, "an interrupt after the refused GO");
    rd(REG_IRQ_STATUS, value);
    check(!value[IRQ_ACQ_DONE], $sformatf("IRQ_STATUS 0x%h after the refused GO", value));
    rd(ch_reg(5, REG_CH_STATE), value);
    check(!value[0], $sformatf("channel 5 running after the refused GO (CH_STATE 0x%h)", value));

    // The same code at four samples a chip, without hand-off
    r = acq_request(0, 4, 1023, 2, 1, 1, 2, 1, port_index(0) + 300);
    r.boc_ratio = 2;
    acq_write_request(r);
    wr(REG_ACQ_CTRL, 32'h0);
    acq_go(r, "BOC(1,1) at four samples a chip", hit);
    acq_wait_done(3_000_000, "BOC(1,1) at four samples a chip", done_cycle);
    acq_expect(r, sat.code, hit, "BOC(1,1) at four samples a chip", res);
    if (res == null) return;
    check(res.detect && res.side_made, $sformatf("testbench: the model gives detect %0d, side-peak test made %0d",
                                                 res.detect, res.side_made));
    acq_check_record(r, res, "BOC(1,1) at four samples a chip", started, words);
    acq_check_time(r, done_cycle, "BOC(1,1) at four samples a chip");
    rd(REG_ACQ_STATUS, value);
    check(value[7:4] == 4'(ACQ_DONE) && value[11:8] == 4'(ACQ_BOC),
          $sformatf("ACQ_STATUS 0x%h after the search", value));
  endtask

  task run(string case_name);
    case (case_name)
      "handoff": case_handoff(0);
      "reacq": case_handoff(1);
      "ring_full": case_ring_full();
      "port_reset": case_port_reset();
      "timing": case_timing();
      "coherent": case_coherent();
      "ring_wrap": case_ring_wrap();
      "reacq_queue": case_reacq_queue();
      "reacq_rejump": case_reacq_rejump();
      "reacq_reset": case_reacq_reset();
      "reacq_go": case_reacq_go();
      "strong_bpsk": case_strong(0);
      "strong_boc": case_strong(1);
      "boc_rule": case_boc_rule();
      default: fail($sformatf("unknown case '%s'", case_name));
    endcase
  endtask
endclass
