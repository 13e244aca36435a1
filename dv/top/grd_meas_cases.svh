// Cases of the measurement tests

class grd_meas_cases extends grd_meas_checks;
  longint unsigned clock_stop_edge[NP];

  // Commands, starts, stops and a commit around the tic, a skipped tic of each kind, a tic on a
  // block start and two tics close together
  task case_snap();
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned k2;
    longint unsigned k3;
    bit skip[NC];
    grd_tb_cfg_t next;
    grd_cmd_words_t words;

    // Channel 17 tracks in vector control with one epoch per integration, so its epoch can be
    // placed on the tic and a commit switch with it
    cfgs[17].track = TRACK_BJ;
    cfgs[17].ctrl = CTRL_VECTOR;
    cfgs[17].int_epochs = 1;
    write_shadow(17, cfgs[17]);
    cmds.shadow[17] = to_shadow(cfgs[17]);

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 128;
    foreach (skip[ch]) skip[ch] = ch >= 20 || ch == 17;
    start_channels(base, 64, skip);

    // Epoch of channel 17 on the tic: its START phase is the tic's distance back, modulo the code
    begin
      longint unsigned t0;
      bit [127:0] span;
      bit [127:0] moved;
      bit [63:0] phase;
      grd_cmd_words_t start;
      t0 = base + 800 + 4 * (37 * 17 % 97) + 64 * 17;
      start = start_words(17, t0, 0.0);
      span = 128'(cfgs[17].len) << 48;
      moved = 128'({start[7][15:0], start[6]}) * 128'(k1 - t0);
      phase = 64'((span - moved % span) % span);
      {start[13], start[12]} = phase;
      send_cmd(start, "START of channel 17 with an epoch on the tic");
      cmds.running[17] = 1;
    end

    // Ring disabled: the first tic is skipped
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 0);
    wr(REG_TB_CTRL, 32'h10);
    read_tb_now(now);
    fire_tic((now + 300) & ~64'd3, 0);
    meas_ring_enable(1);

    // Commands around the first measured tic
    wait_index(k1 - 1500);
    words = make_cmd(OP_RATE, 2, k1, 48'h0000_0100_0000, rate_word(sat_rho[2] + 0.001), 0, 48'h4000_0000_0000,
                     64'h0000_B333_3333_3333, 0, 4'b0011);
    send_cmd(words, "RATE with steps at the tic on channel 2");
    words = make_cmd(OP_RATE, 7, k1 - 64, 48'hFFFF_FF00_0000, rate_word(sat_rho[7]), 0, 0, -64'sh0001_E666_6666_6666, 0,
                     4'b0010);
    send_cmd(words, "RATE before the tic on channel 7");
    words = make_cmd(OP_RATE, 9, k1 + 64, 48'h0, rate_word(sat_rho[1] - 0.002), rate_word(2.0 * (sat_rho[1] - 0.002)),
                     0, 0, 64'h0000_2000_0000_0000, 4'b1100);
    send_cmd(words, "RATE after the tic on channel 9");
    send_cmd(start_words(21, k1, 0.0), "START at the tic on channel 21");
    send_cmd(start_words(22, k1 - 32, 0.1), "START before the tic on channel 22");
    send_cmd(start_words(20, k1 + 32, 0.0), "START after the tic on stopped channel 20");
    send_cmd(start_words(11, k1 + 64, 0.25), "START after the tic on running channel 11");
    run_settle[11].push_back(256 * b1);
    send_cmd(start_words(12, 256 * (b1 + 2) + 16, 0.0), "START two blocks after the tic on channel 12");
    run_settle[12].push_back(256 * (b1 + 2));
    send_cmd(start_words(23, 256 * (b1 + 1) + 8, 0.0), "START in the block after the tic on channel 23");
    for (int ch = 20; ch < NC; ch++) cmds.running[ch] = 1;
    read_tb_now(now);
    stop_channel(13, (now >> 8) + 1, 256 * ((now >> 8) - 3));

    next = cfgs[17];
    next.track = TRACK_DE;
    next.shift = (cfgs[17].shift + 3) % 8;
    for (int j = 0; j < TAPS; j++) next.sc_ofs[j] = (j - 3) * 32;
    write_shadow(17, next);
    wr(REG_COMMIT_ARM, 32'd1 << 17);
    runners[17].commit_valid = 1;
    runners[17].commit_tic   = k1;
    runners[17].commit_cfg   = to_chan_cfg(next);

    // First measured tic, a STOP after the time base passed it and one after its snapshot
    fire_tic(k1, 1);
    wait_index(k1 + 16);
    read_tb_now(now);
    check(now < 256 * (b1 + 1) - 40, $sformatf("testbench: STOP of channel 14 at %0d comes too late", now));
    stop_channel(14, b1 - 1, 256 * (b1 - 1));
    late_tic();
    k2 = 256 * (b1 + 4);
    tic_at(k2);
    wait_index(256 * (b1 + 2) + 64);
    stop_channel(15, b1 + 2, 256 * (b1 + 1));

    // A tic on a block start, then two tics two blocks apart
    fire_tic(k2, 1);
    k3 = 256 * (b1 + 7) + 200;
    fire_tic(k3, 1);
    fire_tic(256 * (b1 + 9) + 4, 1);
    wait_index(256 * (b1 + 14));
    check_all();
  endtask

  // Port 1 goes down during an open tic: by a reset after the time base passed the tic, or by a
  // stopped sample clock before its write index reaches the tic
  task case_port_down(bit stopped_clock);
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned down_edge;
    longint unsigned down_index;
    bit skip[NC];
    string what;
    what = stopped_clock ? "stopped sample clock" : "port reset";

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = stopped_clock ? 256 * b1 + 128 : 256 * b1 + 8;
    foreach (skip[ch]) skip[ch] = ch == 21;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    // A START queued on port 1 for the tic's block, one on port 0 at the tic
    wait_index(k1 - 1500);
    send_cmd(start_words(21, k1 - 4, 0.0), "START before the tic on channel 21 (port 1)");
    cmds.running[21] = 1;
    send_cmd(start_words(22, k1, 0.0), "START at the tic on running channel 22 (port 0)");
    run_settle[22].push_back(256 * b1);
    tic_at(k1);

    if (stopped_clock) begin
      wait_index(k1 - 100);
      smp_run[1] = 0;
      down_edge  = smp_edges[1];
      read_tb_now(down_index);
      wait_tic_count(1);
      repeat (PORT_WATCHDOG_CYCLES + 300) @(posedge clk);
    end else begin
      wait_tic_count(1);
      wait_index(k1 + 120);
      smp_rst_req[1] = 0;
      down_edge = smp_edges[1];
      read_tb_now(down_index);
      check(down_index < 256 * (b1 + 1) - 40, $sformatf("testbench: port reset at %0d comes too late", down_index));
      wait_samples(0, 100);
    end
    // The notes of the port's channels come together and wait for room, so none is dropped
    plan.push_back(make_plan(k1, 1, 1, down_index >> 8, 1));
    note($sformatf("%s on port 1 at index %0d, tic at %0d", what, down_index, k1));

    // Channels on port 1 stopped with PORT; the queued START is flushed while the port is down
    for (int ch = 0; ch < NC; ch++)
      if (cfgs[ch].port == 1) begin
        run_settle[ch].push_back(256 * (b1 - 1));
        cmds.running[ch] = 0;
      end
    send_cmd(make_cmd(OP_STOP, 21, 0, 0, 0, 0, 0, 0, 0), "STOP of channel 21 while its port is down");
    runners[21].flush_from(k1 - 4);
    check_closed(k1, what);

    // The port comes back and its channels start again
    if (stopped_clock) smp_run[1] = 1;
    else smp_rst_req[1] = 1;
    wait_samples(0, 300);
    reanchor_port(1, down_edge);
    wr(REG_TB_CTRL, 32'h10);
    read_tb_now(now);
    for (int ch = 0; ch < NC; ch++)
      if (cfgs[ch].port == 1) begin
        send_cmd(start_words(ch, ((now + 600) & ~64'd3) + 32 * ch, 0.0), $sformatf("START again on channel %0d", ch));
        cmds.running[ch] = 1;
      end
    read_tb_now(now);
    fire_tic(((now + 2500) & ~64'hFF) + 64, 1);
    wait_index(plan[plan.size()-1].index + 2000);
    check_all();
    check(meas_drops == 0, $sformatf("%s: %0d measurement records dropped with an empty ring", what, meas_drops));
  endtask

  // The tic with a port down closes while the port is still down
  task check_closed(longint unsigned k, string what);
    bit found;
    repeat (4000) @(posedge clk);
    meas_ring_consume();
    found = 0;
    foreach (meas_got[r]) if (meas_got[r].is_close() && meas_got[r].tic == k) found = 1;
    check(found, $sformatf("%s: tic %0d not closed while the port is down (%0d records)", what, k, meas_got.size()));
  endtask

  // Ring of 63 records left unread over three tics of 25 records, then freed for a fourth
  task case_ring_full();
    longint unsigned base;
    longint unsigned b1;
    bit skip[NC];
    bit [31:0] value;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, 12, 1);
    wr(REG_TB_CTRL, 32'h10);
    for (int k = 0; k < 3; k++) fire_tic(256 * (b1 + 3 * k) + 64, 1);
    wait_index(256 * (b1 + 10));
    repeat (3000) @(posedge clk);
    rd(ring_reg(RING_MEAS, REG_RING_STATUS), value);
    check(value[1] == 1, $sformatf("measurement ring not FULL after three tics (RING_STATUS 0x%h)", value));
    rd(ring_reg(RING_MEAS, REG_RING_DROPS), value);
    note($sformatf("measurement ring full: %0d records dropped", value));
    meas_ring_consume();
    fire_tic(256 * (b1 + 12) + 64, 1);
    wait_index(256 * (b1 + 17));
    check_all(3, 3);
  endtask

  // Ring 1 of 64 slots wraps over nine tics of 25 records, read by the host between tics. The
  // tics move through the block, one of them on its first sample.
  task case_ring_wrap();
    longint unsigned base;
    longint unsigned b1;
    longint unsigned written;
    bit skip[NC];

    begin_run(base);
    b1 = (base + 7000) >> 8;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, 12, 1);
    wr(REG_TB_CTRL, 32'h10);
    for (int k = 0; k < 9; k++) begin
      fire_tic(256 * (b1 + 3 * k) + 28 * k, 1);
      wait_index(256 * (b1 + 3 * k + 3) - 128);
      meas_ring_consume();
    end
    wait_index(256 * (b1 + 29));
    check_all();

    written = 64'(meas_got.size()) * 16 * MEAS_BEATS;
    check(written >= 3 * 4096, $sformatf("%0d measurement records, fewer than three turns of the ring",
                                         meas_got.size()));
    check(meas_drops == 0, $sformatf("%0d measurement records dropped while the host kept up", meas_drops));
    rd_expect(ring_reg(RING_MEAS, REG_RING_WPTR), 32'(written % 4096), "ring 1 WPTR after the wraps");
    rd_expect(ring_reg(RING_MEAS, REG_RING_RPTR), 32'(written % 4096), "ring 1 RPTR after the wraps");
    note($sformatf("ring 1 wrapped %0d times", written / 4096));
  endtask

  // All 96 channels of the large build on one tic in mid-block and one on a block start
  task case_large();
    longint unsigned base;
    longint unsigned b1;
    longint unsigned k1;
    int stepped;
    int restarted;
    bit skip[NC];
    grd_cmd_words_t words;

    begin_run(base);
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 16, skip);
    b1 = (base + 3200) >> 8;
    k1 = 256 * b1 + 36;
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);
    wait_index(k1 - 1000);
    stepped = NC / 2 + 2;
    restarted = NC - 19;
    words = make_cmd(OP_RATE, stepped, k1, 48'h0000_0300_0000, rate_word(sat_rho[stepped%8] + 0.002), 0,
                     48'h0100_0000_0000, 64'h0000_4000_0000_0000, 0, 4'b0011);
    send_cmd(words, $sformatf("RATE with steps at the tic on channel %0d", stepped));
    send_cmd(start_words(restarted, k1 + 8, 0.0), $sformatf("START after the tic on running channel %0d", restarted));
    run_settle[restarted].push_back(256 * b1);
    fire_tic(k1, 1);
    fire_tic(256 * (b1 + 4), 1);
    wait_index(256 * (b1 + 10));
    check_all();
  endtask

  // Rate in use of channel ch for the pass over block b, from the runner run through b - 1
  function bit [47:0] loop_code_term(int ch, longint unsigned b);
    grd_chan_runner r;
    r = runners[ch];
    r.run(fe.ports, b - 1);
    scratch.load_ctx(r.ctx, r.cfg);
    if (r.upd_pending) scratch.apply_update(r.upd_next);
    scratch.hold_vector_loop();
    return scratch.code_rate_loop;
  endfunction

  // RATE at the tic, four samples before and four after, with and without steps, STARTs on either
  // side of the tic, and code rates in use that the pass over the tic's block stops on, before
  // and after the tic
  task case_steps();
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k1;
    bit skip[NC];
    int stopped[$];
    grd_cmd_words_t words;

    // Channels 9 to 13 close the DLL through profile 1, so that their loop code term is nonzero
    begin
      bit [31:0] profile[LOOP_PROFILE_WORDS];
      foreach (profile[w]) profile[w] = 0;
      profile[6] = 32'h0000_0001;
      write_profile(1, profile);
    end
    for (int ch = 9; ch <= 13; ch++) begin
      cfgs[ch].ctrl = CTRL_SCALAR;
      cfgs[ch].loop[0] = 1;
      write_shadow(ch, cfgs[ch]);
      cmds.shadow[ch] = to_shadow(cfgs[ch]);
    end

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 132;
    foreach (skip[ch]) skip[ch] = ch >= 20 && ch <= 21;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    wait_index(k1 - 1500);
    words = make_cmd(OP_RATE, 2, k1, 48'h0000_0200_0000, rate_word(sat_rho[2] + 0.0005), 48'h0000_0001_0000_0000,
                     48'h5000_0000_0000, 64'h0000_C000_0000_0001, 64'h0000_3000_0000_0000, 4'b0111);
    send_cmd(words, "RATE with steps at the tic on channel 2");
    words = make_cmd(OP_RATE, 3, k1 - 4, 48'hFFFF_FE00_0000, rate_word(sat_rho[3] - 0.0005), 0, 48'hA000_0000_0001,
                     -64'sh0001_8000_0000_0003, 0, 4'b0011);
    send_cmd(words, "RATE with steps four samples before the tic on channel 3");
    words = make_cmd(OP_RATE, 4, k1 + 4, 48'h0000_0000_0100, rate_word(sat_rho[4]), 0, 48'h0000_0000_1000,
                     64'h0001_FFFF_FFFF_FFFF, 0, 4'b0011);
    send_cmd(words, "RATE with steps four samples after the tic on channel 4");
    words = make_cmd(OP_RATE, 5, k1 - 4, 48'h0000_0300_0000, rate_word(sat_rho[5] + 0.001), 0, 0, 0, 0, 4'b0000);
    send_cmd(words, "RATE without steps four samples before the tic on channel 5");
    words = make_cmd(OP_RATE, 6, k1 + 4, 48'hFFFF_FD00_0000, rate_word(sat_rho[6] - 0.001), 0, 0, 0, 0, 4'b0000);
    send_cmd(words, "RATE without steps four samples after the tic on channel 6");
    words = make_cmd(OP_RATE, 8, k1 - 4, 48'h0000_0010_0000, rate_word(sat_rho[0]), 0, 48'h0800_0000_0000,
                     64'h0000_0800_0000_0000, 0, 4'b0011);
    send_cmd(words, "RATE with steps four samples before the tic on channel 8");
    words = make_cmd(OP_RATE, 8, 256 * (b1 + 1) + 4, 48'h0000_0020_0000, rate_word(sat_rho[0]), 0,
                     48'h0400_0000_0000, -64'sh0000_0800_0000_0000, 0, 4'b0011);
    send_cmd(words, "second RATE with steps in the block after the tic on channel 8");
    send_cmd(start_words(20, k1 - 4, 0.0), "START four samples before the tic on channel 20");
    send_cmd(start_words(21, k1 + 4, 0.0), "START four samples after the tic on channel 21");
    cmds.running[20] = 1;
    cmds.running[21] = 1;
    tic_at(k1);

    // Code rates that stop a channel: the loop term for the tic's block is known once block
    // b1 - 1 is complete, and the command rate is chosen to push the rate in use past half a chip
    wait_index(256 * b1 + 8);
    for (int p = 0; p < NP; p++) feed_upto(p, smp_edges[p]);
    for (int ch = 9; ch < NC && stopped.size() < 2; ch++) begin
      bit [47:0] term;
      if ((ch >= 20 && ch <= 21) || cfgs[ch].ctrl == CTRL_VECTOR) continue;
      term = loop_code_term(ch, b1);
      if (term == 0 || !runners[ch].running || runners[ch].cmd_next < runners[ch].cmds.size()) continue;
      words = make_cmd(OP_RATE, ch, (stopped.size() == 0) ? k1 - 8 : k1 + 8, 0,
                       term[47] ? 48'h0 : 48'h7FFF_FFFF_FFFF, 0, 0, 0, 0, 4'b0000);
      send_cmd(words, $sformatf("RATE with a code rate in use past half a chip %s the tic on channel %0d",
                                (stopped.size() == 0) ? "before" : "after", ch));
      stopped.push_back(ch);
    end
    check(stopped.size() == 2, $sformatf("testbench: %0d channels with a loop code term for the CONFIG stops",
                                         stopped.size()));
    read_tb_now(now);
    check(now + 8 < k1, $sformatf("testbench: the CONFIG commands end at %0d, too close to the tic", now));

    fire_tic(k1, 1);
    fire_tic(256 * (b1 + 3) + 64, 1);
    wait_index(256 * (b1 + 9));
    check_all();
  endtask

  // A tic late in a block, the next one on the following block start while the first is
  // open, a third fired while both are open, and a late one. The third fires within 100 samples
  // of the first tic's block completing, while at most 100 of the 24 passes over that block
  // (64 streaming cycles each at four samples per clock) can have ended, so the first tic is
  // still open.
  task case_two_open();
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k3;
    bit skip[NC];

    begin_run(base);
    b1 = (base + 7000) >> 8;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);
    wait_index(256 * b1 - 1500);
    fire_tic(256 * b1 + 200, 1);
    read_tb_now(now);
    check(now + 8 < 256 * (b1 + 1), $sformatf("testbench: second tic written at %0d, too late", now));
    fire_tic(256 * (b1 + 1), 1);
    read_tb_now(now);
    k3 = (now + 40) & ~64'd3;
    check(k3 <= 256 * (b1 + 1) + 100, $sformatf("testbench: third tic at %0d comes too late", k3));
    fire_tic(k3, 0);
    late_tic();
    fire_tic(256 * (b1 + 5) + 64, 1);
    wait_index(256 * (b1 + 10));
    check_all();
  endtask

  // A second tic written into the block of an open one is skipped, because a pass takes one
  // snapshot. A RATE with steps, a restart and a STOP between the two tics change the channels
  // that the next measured tic sees, and its closing record counts the skipped tic.
  task case_same_block();
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned k2;
    bit skip[NC];
    grd_cmd_words_t words;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 40;
    k2 = 256 * b1 + 200;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    wait_index(k1 - 1500);
    words = make_cmd(OP_RATE, 2, k1 + 32, 48'h0000_0100_0000, rate_word(sat_rho[2] + 0.001), 0, 48'h2000_0000_0000,
                     64'h0000_9000_0000_0000, 0, 4'b0011);
    send_cmd(words, "RATE with steps between the tics on channel 2");
    send_cmd(start_words(11, k1 + 64, 0.25), "START between the tics on running channel 11");
    run_settle[11].push_back(256 * b1);
    fire_tic(k1, 1);

    read_tb_now(now);
    check(now + 40 < k2, $sformatf("testbench: second tic written at %0d, too late", now));
    stop_channel(14, b1 - 1, 256 * (b1 - 1));
    fire_tic(k2, 0);
    read_tb_now(now);
    check(now < 256 * (b1 + 1), $sformatf("testbench: second tic seen at %0d, after its block", now));
    fire_tic(256 * (b1 + 5) + 64, 1);
    wait_index(256 * (b1 + 10));
    check_all();
  endtask

  // Port 1 runs some 160 samples behind port 0, so the tic early in block b waits for port 1's
  // passes over b while the next tic, early in block b + 1, has fired. A channel of port 0 that
  // has had its pass over b is stopped then, and its HOST note for the later tic reaches the ring
  // before the earlier tic's closing record.
  task case_interleave();
    localparam int STOPPED = 4;
    longint unsigned base;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned k2;
    longint unsigned behind;
    longint unsigned limit;
    int first_member;
    int first_close;
    bit skip[NC];
    bit [31:0] value;

    begin_run(base);
    repeat (2) begin
      smp_run[1] = 0;
      repeat (1000) @(posedge clk);
      smp_run[1] = 1;
      wait_samples(1, 20);
    end
    behind = index_now(0) - index_now(1);
    check(behind > 140 && behind < 200, $sformatf("testbench: port 1 is %0d samples behind after the holds", behind));
    check(cfgs[STOPPED].port == 0, "testbench: the stopped channel is not on port 0");
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 8;
    k2 = 256 * (b1 + 1) + 8;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    wait_index(k1 - 1500);
    fire_tic(k1, 1);
    fire_tic(k2, 1);

    // CH_BLOCK moves past b once the pass over b is under way, and that pass completes
    wait_index(k2 + 8);
    limit = cycle + 4000;
    do begin
      rd(ch_reg(STOPPED, REG_CH_BLOCK), value);
      if (cycle > limit) fail($sformatf("testbench: channel %0d never reached block %0d", STOPPED, b1 + 1));
    end while (value < 32'(b1 + 1) && cycle <= limit);
    stop_channel(STOPPED, b1, 256 * (b1 - 1));
    check(stop_t_lo[STOPPED] > k2 && stop_t_hi[STOPPED] + 40 < k2 + behind,
          $sformatf("testbench: STOP of channel %0d taken between %0d and %0d, not after the tic %0d or too late",
                    STOPPED, stop_t_lo[STOPPED], stop_t_hi[STOPPED], k2));
    fire_tic(256 * (b1 + 5) + 64, 1);
    wait_index(256 * (b1 + 10));
    check_all();

    first_member = -1;
    first_close = -1;
    foreach (meas_got[r]) begin
      if (first_member < 0 && meas_got[r].tic == k2 && !meas_got[r].is_close()) first_member = r;
      if (first_close < 0 && meas_got[r].tic == k1 && meas_got[r].is_close()) first_close = r;
    end
    note($sformatf("first member record of tic %0d at %0d, closing record of tic %0d at %0d", k2, first_member, k1,
                   first_close));
    check(first_member >= 0 && first_close >= 0 && first_member < first_close,
          $sformatf("no member record of tic %0d before the closing record of tic %0d", k2, k1));
  endtask

  // Measurements off: with TIC_EN clear no tic fires, with ring 1 disabled tics fire and are
  // skipped; neither offers a record, and the channels' dumps match the model throughout
  task case_meas_off();
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    bit skip[NC];
    bit [31:0] value;
    int bursts;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 0);
    wr(REG_IRQ_STATUS, 32'h3FFF);

    // TIC_EN clear
    wait_index(256 * b1 - 1500);
    tic_at(256 * b1 + 64);
    wait_index(256 * (b1 + 3));
    rd_expect(REG_TIC_COUNT, 0, "TIC_COUNT with TIC_EN clear");
    rd(REG_IRQ_STATUS, value);
    check(value[3] == 0, $sformatf("IRQ_TIC set with TIC_EN clear (IRQ_STATUS 0x%h)", value));

    // Ring 1 disabled
    read_tb_now(now);
    tic_at((now + 400) & ~64'd3);
    wr(REG_TB_CTRL, 32'h10);
    plan.push_back(make_plan((now + 400) & ~64'd3, 0));
    wait_tic_count(1);
    fire_tic(256 * (b1 + 6) + 128, 0);
    wait_index(256 * (b1 + 9));
    rd(REG_IRQ_STATUS, value);
    check(value[3] == 1, $sformatf("IRQ_TIC not set by the tics with ring 1 disabled (IRQ_STATUS 0x%h)", value));
    rd_expect(ring_reg(RING_MEAS, REG_RING_WPTR), 0, "RING_WPTR of ring 1 while disabled");
    rd_expect(ring_reg(RING_MEAS, REG_RING_DROPS), 0, "RING_DROPS of ring 1 while disabled");
    rd_expect(ring_reg(RING_MEAS, REG_RING_STATUS), 0, "RING_STATUS of ring 1 while disabled");
    bursts = 0;
    foreach (mem_bursts[b]) if (mem_bursts[b].id == RING_MEAS) bursts++;
    check(bursts == 0, $sformatf("%0d bursts on ring 1 with measurements off", bursts));

    // On again: the next closing record counts both skipped tics
    meas_ring_enable(1);
    fire_tic(256 * (b1 + 11) + 40, 1);
    wait_index(256 * (b1 + 15));
    check_all();
  endtask

  // An error response on the fifth burst of ring 1: the ring stops with ERROR, the response and
  // IRQ_AXI_ERROR, the tic fired while it is disabled is skipped, and once ENABLE is set again the
  // writer goes on from the failing slot
  task case_axi_error();
    longint unsigned base;
    longint unsigned b1;
    bit skip[NC];
    bit [31:0] value;
    int irq_before;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, 32'd1 << 9);
    irq_before = irq_rise.size();

    // The failing AW is the fifth with awid 1; its number is the AW count when it is presented
    fork
      begin
        int seen;
        int pending;
        seen = 0;
        pending = -1;
        while (meas_err_num < 0) begin
          @(negedge clk);
          if (rst_n && m_awvalid === 1'b1 && m_awid == AXI_ID_W'(RING_MEAS) && int'(mem_aw_count) != pending) begin
            pending = int'(mem_aw_count);
            seen++;
            if (seen == 5) begin
              mem_err_burst[mem_aw_count] = AXI_RESP_SLVERR;
              meas_err_num = int'(mem_aw_count);
            end
          end
        end
      end
    join_none

    fire_tic(256 * b1 + 96, 1);
    wait_index(256 * (b1 + 3));
    repeat (2000) @(posedge clk);
    check(meas_err_num >= 0, "testbench: no fifth burst on ring 1");
    rd(ring_reg(RING_MEAS, REG_RING_STATUS), value);
    check(value[0] == 1 && value[3:2] == AXI_RESP_SLVERR,
          $sformatf("ring 1 status 0x%h after SLVERR, expected ERROR with response 2", value));
    rd(ring_reg(RING_MEAS, REG_RING_CTRL), value);
    check(value[0] == 0, $sformatf("ring 1 still enabled after SLVERR (RING_CTRL 0x%h)", value));
    rd(ring_reg(RING_MEAS, REG_RING_WPTR), value);
    check(value == 4 * 16 * MEAS_BEATS, $sformatf("ring 1 WPTR 0x%h after an error on its fifth record", value));
    rd(REG_IRQ_STATUS, value);
    check(value[9] == 1, $sformatf("IRQ_AXI_ERROR not set (IRQ_STATUS 0x%h)", value));
    check(irq_rise.size() > irq_before && irq === 1'b1, "o_irq not raised by the ring 1 error");
    rd(ring_reg(RING_DUMP, REG_RING_STATUS), value);
    check(value[0] == 0, $sformatf("dump ring status 0x%h after the ring 1 error", value));

    // A tic while ring 1 is stopped is skipped
    fire_tic(256 * (b1 + 5) + 16, 0);
    wait_index(256 * (b1 + 8));
    wr(REG_IRQ_STATUS, 32'd1 << 9);
    repeat (4) @(posedge clk);
    check(irq === 1'b0, "o_irq still high after IRQ_AXI_ERROR was cleared");
    meas_ring.enable = 1;
    meas_reenable_cycle = cycle;
    wr(ring_reg(RING_MEAS, REG_RING_CTRL), (32'(meas_ring.size_log2) << 8) | 32'h1);
    rd(ring_reg(RING_MEAS, REG_RING_STATUS), value);
    check(value[0] == 0, $sformatf("ERROR of ring 1 not cleared by ENABLE (RING_STATUS 0x%h)", value));

    fire_tic(256 * (b1 + 9) + 200, 1);
    wait_index(256 * (b1 + 14));
    check_all(1, 1);
  endtask

  // Ring 1 held by the memory while every token of a tic arrives: every member record waits in the
  // assembler's buffer, none is dropped, and the closing record counts every member
  task case_queue_full();
    longint unsigned base;
    longint unsigned b1;
    bit skip[NC];

    begin_run(base);
    b1 = (base + 7000) >> 8;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);
    fire_tic(256 * b1 + 128, 1);
    wait_index(256 * (b1 + 1) - 8);
    mem_stall = 1;
    repeat (3500) @(posedge clk);
    mem_stall = 0;
    fire_tic(256 * (b1 + 5) + 64, 1);
    wait_index(256 * (b1 + 10));
    check_all();
    check(meas_drops == 0, $sformatf("%0d measurement records dropped while ring 1 had room", meas_drops));
  endtask

  // The write channel held from just after a tic until after the next has fired and most of its
  // tokens are in, then random write backpressure, then held across three tics, of which the third
  // finds both slots held and is skipped. Every snapshot of every measured tic must reach ring 1.
  // Tics are placed through TIC_NEXT six blocks apart, closer than the specified tic periods, so
  // that the large build runs in a few minutes. Before each tic that must be measured the host
  // waits until ring 1 has written the closing records that free a slot. Vector control keeps the
  // loop terms at zero, so the snapshot invariant holds without the dump records that the long
  // holds drop.
  task case_write_hold();
    localparam int SPACING = 6;
    longint unsigned base;
    longint unsigned k;
    int tics_written;
    bit skip[NC];

    for (int ch = 0; ch < NC; ch++) begin
      cfgs[ch].ctrl = CTRL_VECTOR;
      write_shadow(ch, cfgs[ch]);
      cmds.shadow[ch] = to_shadow(cfgs[ch]);
    end
    dump_drops_allowed = 1;
    begin_run(base);
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, (NC > 24) ? 16 : 64, skip);
    meas_ring_setup(MEAS_BASE, 17, 1);
    wr(REG_TB_CTRL, 32'h10);
    k = 256 * ((base + 7000) >> 8) + 100;

    // Held for a whole tic spacing and three blocks more
    fire_tic(k, 1);
    mem_stall = 1;
    k += 256 * SPACING;
    fire_tic(k, 1);
    wait_index(k + 256 * 3);
    mem_stall = 0;
    note("write channel released after one tic spacing");

    // Random backpressure
    mem_ready_pct = 20;
    tics_written = 2;
    for (int t = 0; t < 2; t++) begin
      next_free_tic(k, SPACING, 1 + t);
      fire_tic(k, 1);
    end
    tics_written = 4;

    // Held across three tics: the third is skipped and counted by the next
    next_free_tic(k, SPACING, tics_written);
    mem_ready_pct = 70;
    fire_tic(k, 1);
    mem_stall = 1;
    k += 256 * SPACING;
    fire_tic(k, 1);
    k += 256 * SPACING;
    fire_tic(k, 0);
    wait_index(k + 256);
    mem_stall = 0;
    note("write channel released after two tic spacings");
    tics_written = 6;
    next_free_tic(k, SPACING, tics_written);
    fire_tic(k, 1);
    wait_index(k + 256 * 5);
    check_all();
    check(meas_drops == 0, $sformatf("%0d measurement records dropped while ring 1 had room", meas_drops));
    rd(ring_reg(RING_DUMP, REG_RING_DROPS), meas_drops);
    note($sformatf("%0d dump records dropped at the loop engine during the holds", meas_drops));
  endtask

  // The same at the specified tic period of 1 ms: the write channel held from just after a tic
  // until three blocks after the next, then stalled at random for the tic after that
  task case_hold_period();
    localparam int PERIOD = 32736;
    longint unsigned base;
    longint unsigned k;
    bit skip[NC];

    watchdog_cycles = 1_600_000;
    for (int ch = 0; ch < NC; ch++) begin
      cfgs[ch].ctrl = CTRL_VECTOR;
      write_shadow(ch, cfgs[ch]);
      cmds.shadow[ch] = to_shadow(cfgs[ch]);
    end
    dump_drops_allowed = 1;
    begin_run(base);
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, (NC > 24) ? 16 : 64, skip);
    meas_ring_setup(MEAS_BASE, 17, 1);
    wr(REG_TIC_PERIOD, PERIOD);
    k = 256 * ((base + 7000) >> 8) + 100;
    tic_at(k);
    wr(REG_TB_CTRL, 32'h10);

    // Each tic fires from TIC_PERIOD; the plan follows it
    plan.push_back(make_plan(k, 1));
    wait_tic_count(plan.size(), 200_000);
    mem_stall = 1;
    k += PERIOD;
    plan.push_back(make_plan(k, 1));
    wait_tic_count(plan.size(), 500_000);
    wait_index(k + 256 * 3);
    mem_stall = 0;
    note("write channel released after one tic period");
    mem_ready_pct = 20;
    k += PERIOD;
    plan.push_back(make_plan(k, 1));
    wait_tic_count(plan.size(), 500_000);
    wait_index(k + 256 * 5);
    mem_ready_pct = 70;
    wr(REG_TB_CTRL, 32'h0);
    check_all();
    check(meas_drops == 0, $sformatf("%0d measurement records dropped while ring 1 had room", meas_drops));
    rd(ring_reg(RING_DUMP, REG_RING_DROPS), meas_drops);
    note($sformatf("%0d dump records dropped at the loop engine during the hold", meas_drops));
  endtask

  // The next tic, at least spacing blocks after k, once ring 1 has written every record of the
  // first tics measured tics, so that at most one slot is held when it fires
  task next_free_tic(inout longint unsigned k, input int spacing, input int tics);
    bit [31:0] wptr;
    longint unsigned now;
    longint unsigned limit;
    limit = cycle + 200_000;
    do begin
      repeat (100) @(posedge clk);
      rd(ring_reg(RING_MEAS, REG_RING_WPTR), wptr);
      check(cycle < limit, $sformatf("ring 1 WPTR 0x%h, waiting for %0d tics", wptr, tics));
    end while (cycle < limit && wptr < 32'(tics * (NC + 1) * 16 * MEAS_BEATS));
    read_tb_now(now);
    k += 256 * spacing;
    if (k < now + 256) k = 256 * ((now >> 8) + 2) + 100;
  endtask

  // Core reset while a tic is open: no closing record for it, and the block measures again
  task case_core_reset();
    longint unsigned base;
    longint unsigned b1;
    longint unsigned k1;
    bit skip[NC];
    bit [31:0] value;
    int old_records;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 128;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);
    fire_tic(k1, 1);
    wait_index(256 * (b1 + 1) - 260);
    consuming = 0;
    wait (!consumer_running);
    wait_index(256 * (b1 + 1) + 30);
    first_cycle_access(32'h5EA5_0001);
    rd_expect(REG_TIC_COUNT, 0, "TIC_COUNT after core reset");
    rd_expect(ring_reg(RING_MEAS, REG_RING_CTRL), 0, "ring 1 RING_CTRL after core reset");
    rd_expect(ring_reg(RING_MEAS, REG_RING_WPTR), 0, "ring 1 RING_WPTR after core reset");

    // Records of the open tic that reached memory are member records only
    old_records = 0;
    foreach (mem_bursts[b])
      if (mem_bursts[b].id == RING_MEAS) begin
        grd_beat_t beats[MEAS_BEATS];
        grd_meas_rec rec;
        for (int k = 0; k < MEAS_BEATS; k++) beats[k] = mem_data[(mem_bursts[b].addr >> 4) + 32'(k)];
        rec = new();
        rec.unpack(beats);
        check(rec.tic == k1 && !rec.is_close(), $sformatf("record before the core reset: %s", rec.show()));
        old_records++;
      end
    note($sformatf("core reset with tic %0d open, %0d of its member records written", k1, old_records));
    meas_burst_from = mem_bursts.size();

    // Everything again from the reset state
    models_after_core_reset();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    setup_ring();
    for (int ch = 0; ch < NC; ch++) write_shadow(ch, cfgs[ch]);
    wait_samples(0, 100);
    plan.delete();
    meas_got.delete();
    begin_run(base);
    b1 = (base + 7000) >> 8;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);
    fire_tic(256 * b1 + 160, 1);
    wait_index(256 * (b1 + 5));
    rd(ring_reg(RING_MEAS, REG_RING_STATUS), value);
    check(value == 0, $sformatf("ring 1 status 0x%h after the core reset", value));
    check_all();
  endtask

  // Edge of port p that captures sample index, counted from the port's anchor
  function longint unsigned edge_of(int p, longint unsigned index);
    return anchor_edge[p] + (index - anchor_w[p]);
  endfunction

  // Anchor every port at its last fed edge, for ports that no longer run in step
  task anchor_from_model();
    for (int p = 0; p < NP; p++) begin
      feed_upto(p, smp_edges[p]);
      anchor_edge[p] = fed_edge[p] - 1;
      anchor_w[p] = fe.ports[p].w - 1;
    end
  endtask

  // STOP on the register path with word 0 of the command already written. The verdict falls
  // between the first and the last cycle of the CMD_ISSUE write.
  task timed_stop(int ch, output longint unsigned first, output longint unsigned last);
    grd_cmd_words_t words;
    bit [1:0] resp;
    words = make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0);
    first = cycle;
    axil_write(REG_CMD_ISSUE, 32'h1, resp);
    last = cycle;
    cmds.apply(words, REJ_NONE);
    check(resp == AXI_RESP_OKAY, $sformatf("STOP of channel %0d answered %0d", ch, resp));
    runners[ch].stop_valid = 1;
    cmds.running[ch] = 0;
  endtask

  // STOPs a few cycles either side of the time base passing the tic. PPS_NEXT is the tic plus one,
  // so o_pps rises at most four cycles after the first cycle with T > K. A STOP whose write ended
  // more than six cycles before the rise was taken with T <= K and makes no member. One written
  // after the rise gives a HOST note. Port 1's clock is held just short of the tic meanwhile, so the
  // STOPs after the rise also come before every port has passed K. The tic lies early in its
  // block, so no pass over it can have started.
  task case_stop_edge();
    longint unsigned base;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned rise;
    longint unsigned first[NC];
    longint unsigned last[NC];
    int stopped[4] = '{5, 10, 6, 15};
    bit skip[NC];
    bit [31:0] value;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 16;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_PPS_WIDTH, 64);
    wr(REG_PPS_NEXT_LO, 32'(k1 + 1));
    wr(REG_PPS_NEXT_HI, 32'((k1 + 1) >> 32));
    wr(REG_TB_CTRL, 32'h30);
    tic_at(k1);
    plan.push_back(make_plan(k1, 1));
    for (int k = 1; k < CMD_WORDS; k++) wr(REG_CMD_DATA + 16'(4 * k), 0);

    // Two STOPs before, two after
    wait_index(k1 - 200);
    wait (smp_edges[1] > edge_of(1, k1 - 8));
    smp_run[1] = 0;
    wr(REG_CMD_DATA, 32'(OP_STOP) | (32'(stopped[0]) << 8));
    wait (smp_edges[0] > edge_of(0, k1 - 3));
    timed_stop(stopped[0], first[stopped[0]], last[stopped[0]]);
    wr(REG_CMD_DATA, 32'(OP_STOP) | (32'(stopped[1]) << 8));
    wait (smp_edges[0] > edge_of(0, k1 - 1));
    timed_stop(stopped[1], first[stopped[1]], last[stopped[1]]);
    wr(REG_CMD_DATA, 32'(OP_STOP) | (32'(stopped[2]) << 8));
    while (pps !== 1'b1) @(posedge clk);
    rise = cycle;
    timed_stop(stopped[2], first[stopped[2]], last[stopped[2]]);
    wr(REG_CMD_DATA, 32'(OP_STOP) | (32'(stopped[3]) << 8));
    timed_stop(stopped[3], first[stopped[3]], last[stopped[3]]);
    repeat (200) @(posedge clk);
    smp_run[1] = 1;
    note($sformatf("o_pps rose %0d cycles after the edge of sample %0d", rise - smp_log[0][edge_of(0, k1)].core_cycle,
                   k1));

    foreach (stopped[s]) begin
      int ch;
      ch = stopped[s];
      runners[ch].stop_block = b1 - 1;
      run_settle[ch].push_back(256 * (b1 - 1));
      if (last[ch] + 6 < rise) begin
        stop_t_lo[ch] = 0;
        stop_t_hi[ch] = k1;
      end else if (first[ch] >= rise) begin
        stop_t_lo[ch] = k1 + 1;
        stop_t_hi[ch] = k1 + 1;
      end else begin
        fail($sformatf("testbench: STOP of channel %0d written in cycles %0d to %0d, too close to o_pps at %0d", ch,
                       first[ch], last[ch], rise));
      end
      note($sformatf("STOP of channel %0d written %0d to %0d cycles from o_pps", ch, longint'(first[ch] - rise),
                     longint'(last[ch] - rise)));
    end
    check(stop_t_hi[stopped[0]] == k1 && stop_t_hi[stopped[1]] == k1 && stop_t_lo[stopped[2]] > k1 &&
          stop_t_lo[stopped[3]] > k1, "testbench: the STOPs did not fall two before and two after the tic");
    wait_tic_count(1);
    fire_tic(256 * (b1 + 3) + 100, 1);
    wait_index(256 * (b1 + 8));
    foreach (stopped[s]) begin
      rd(ch_reg(stopped[s], REG_CH_STATE), value);
      check(value[0] == 0 && value[3:1] == STOP_HOST,
            $sformatf("channel %0d CH_STATE 0x%h after its STOP, expected stopped with HOST", stopped[s], value));
    end
    check_all();
  endtask

  // Port 1 goes down while port 0 holds the time base at the tic: port 0's clock stops right
  // after the sample before K, so T stays at K. Port 1's running channels and its queued START
  // are no members, because T had not passed K when the port went down.
  task case_held_down();
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned held_cycle;
    longint unsigned down_edge;
    bit skip[NC];
    bit [31:0] status;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 128;
    foreach (skip[ch]) skip[ch] = ch == 21;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    wait_index(k1 - 1500);
    send_cmd(start_words(21, k1 - 4, 0.0), "START before the tic on channel 21 (port 1)");
    cmds.running[21] = 1;
    tic_at(k1);

    // Port 0 held at K, port 1 reset behind it
    wait (smp_edges[0] > edge_of(0, k1 - 1));
    smp_run[0] = 0;
    held_cycle = cycle;
    wait_tic_count(1);
    read_tb_now(now);
    check(now == k1, $sformatf("testbench: time base at %0d, not held at the tic %0d", now, k1));
    smp_rst_req[1] = 0;
    down_edge = smp_edges[1];
    do rd(port_reg(1, REG_PORT_STATUS), status); while (status[0]);
    read_tb_now(now);
    check(now == k1, $sformatf("testbench: time base at %0d when port 1 went down, not held at %0d", now, k1));
    check(cycle - held_cycle < 1500, $sformatf("testbench: port 0 held for %0d cycles", cycle - held_cycle));
    smp_run[0] = 1;
    plan.push_back(make_plan(k1, 1, 1, k1 >> 8, 0));
    note($sformatf("port 1 down with the time base held at the tic %0d for %0d cycles", k1, cycle - held_cycle));

    for (int ch = 0; ch < NC; ch++)
      if (cfgs[ch].port == 1) begin
        run_settle[ch].push_back(256 * (b1 - 1));
        cmds.running[ch] = 0;
      end
    send_cmd(make_cmd(OP_STOP, 21, 0, 0, 0, 0, 0, 0, 0), "STOP of channel 21 while its port is down");
    runners[21].flush_from(k1 - 4);
    check_closed(k1, "port 1 down behind the held time base");

    // Port 1 comes back past every index it wrote before
    wait_index(k1 + 600);
    smp_rst_req[1] = 1;
    wait_samples(0, 300);
    reanchor_port(1, down_edge);
    wr(REG_TB_CTRL, 32'h10);
    read_tb_now(now);
    for (int ch = 0; ch < NC; ch++)
      if (cfgs[ch].port == 1) begin
        send_cmd(start_words(ch, ((now + 600) & ~64'd3) + 32 * ch, 0.0), $sformatf("START again on channel %0d", ch));
        cmds.running[ch] = 1;
      end
    read_tb_now(now);
    fire_tic(((now + 2500) & ~64'hFF) + 64, 1);
    wait_index(plan[plan.size()-1].index + 2000);
    check_all();
    check(meas_drops == 0, $sformatf("%0d measurement records dropped with an empty ring", meas_drops));
    begin
      int on_port0;
      on_port0 = 0;
      foreach (meas.tics[0].members[ch]) if (cfgs[ch].port == 0) on_port0++;
      check(on_port0 == 12 && meas.tics[0].members.num() == 12,
            $sformatf("testbench: the held tic has %0d members, %0d of them on port 0, expected the 12 of port 0",
                      meas.tics[0].members.num(), on_port0));
    end
  endtask

  // Port 1 goes down after the time base passed an early tic, with all twelve of its channels
  // running and ring 1 empty. The write channels are held while the twelve notes arrive, so they
  // must wait for room in the assembler and none may be dropped.
  task case_port_notes();
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned down_edge;
    longint unsigned down_index;
    bit skip[NC];
    int on_port;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 8;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);
    on_port = 0;
    for (int ch = 0; ch < NC; ch++) if (cfgs[ch].port == 1) on_port++;
    check(on_port == 12, $sformatf("testbench: %0d channels on port 1", on_port));

    fire_tic(k1, 1);
    wait_index(k1 + 120);
    mem_stall = 1;
    smp_rst_req[1] = 0;
    down_edge = smp_edges[1];
    read_tb_now(down_index);
    repeat (600) @(posedge clk);
    mem_stall = 0;
    read_tb_now(now);
    check(now < 256 * (b1 + 1) - 20, $sformatf("testbench: write channels held until %0d, into the passes", now));
    plan[0].port_down(1, down_index >> 8, 1);
    for (int ch = 0; ch < NC; ch++)
      if (cfgs[ch].port == 1) begin
        run_settle[ch].push_back(256 * (b1 - 1));
        cmds.running[ch] = 0;
      end
    check_closed(k1, "port notes");

    smp_rst_req[1] = 1;
    wait_samples(0, 300);
    reanchor_port(1, down_edge);
    wr(REG_TB_CTRL, 32'h10);
    read_tb_now(now);
    for (int ch = 0; ch < NC; ch++)
      if (cfgs[ch].port == 1) begin
        send_cmd(start_words(ch, ((now + 600) & ~64'd3) + 32 * ch, 0.0), $sformatf("START again on channel %0d", ch));
        cmds.running[ch] = 1;
      end
    read_tb_now(now);
    fire_tic(((now + 2500) & ~64'hFF) + 64, 1);
    wait_index(plan[plan.size()-1].index + 2000);
    check_all();
    check(meas_drops == 0, $sformatf("%0d measurement records dropped with an empty ring", meas_drops));
    begin
      int port_notes;
      port_notes = 0;
      foreach (meas.tics[0].members[ch])
        if (meas.tics[0].members[ch].flags[MFLAG_NOTE] && meas.tics[0].members[ch].reason == STOP_PORT) port_notes++;
      check(port_notes == 12, $sformatf("testbench: the model has %0d PORT notes, expected 12", port_notes));
    end
  endtask

  // Two channels on port 1 with their epochs together dump in the pass before the tic's block,
  // and the loop engine's dump input is held from just before that pass until port 1 has written
  // four blocks past the tic's, so both wait for their loop updates and their passes over the
  // tic's block read overwritten words. One of them also stops there on the code rate check, at
  // a RATE target before the tic. Both give OVERRUN notes, and that channel records CONFIG. A
  // channel on each port without dumps runs on and gives a snapshot. The drift check keeps every
  // port within a block of the time base, so only a pass that waits can overrun.
  task case_overrun_config();
    int held[2] = '{1, 9};
    int free[2] = '{13, 4};
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned target;
    longint unsigned epoch_at;
    real period;
    real next;
    bit skip[NC];
    bit [31:0] value;
    bit [47:0] term;
    grd_cmd_words_t words;

    // Channels 1 and 9 track the same satellite and close the DLL through profile 1, and the
    // other two never dump within the run
    begin
      bit [31:0] profile[LOOP_PROFILE_WORDS];
      foreach (profile[w]) profile[w] = 0;
      profile[6] = 32'h0000_0001;
      write_profile(1, profile);
    end
    foreach (held[k]) begin
      cfgs[held[k]].ctrl = CTRL_SCALAR;
      cfgs[held[k]].loop[0] = 1;
      cfgs[held[k]].int_epochs = 1;
    end
    foreach (free[k]) begin
      cfgs[free[k]].ctrl = CTRL_VECTOR;
      cfgs[free[k]].int_epochs = 20;
    end
    for (int ch = 0; ch < NC; ch++) begin
      skip[ch] = 1;
      write_shadow(ch, cfgs[ch]);
      cmds.shadow[ch] = to_shadow(cfgs[ch]);
    end
    foreach (held[k]) skip[held[k]] = 0;
    foreach (free[k]) skip[free[k]] = 0;

    begin_run(base);
    foreach (held[k]) skip[held[k]] = 1;
    start_channels(base, 64, skip);
    foreach (held[k]) begin
      send_cmd(start_words(held[k], base + 1000, 0.0), $sformatf("START channel %0d", held[k]));
      cmds.running[held[k]] = 1;
    end
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    // The tic's block follows a common epoch well inside its block
    wait_index(base + 6000);
    for (int p = 0; p < NP; p++) feed_upto(p, smp_edges[p]);
    runners[held[0]].run(fe.ports, (fe.ports[1].w >> 8) - 2);
    check(runners[held[0]].dumps.size() != 0, "testbench: channel 1 has no dump to take the epoch period from");
    if (runners[held[0]].dumps.size() == 0) return;
    period = real'(cfgs[held[0]].len) * 281474976710656.0 / real'(runners[held[0]].dumps[$].code_rate);
    next = real'(runners[held[0]].dumps[$].index);
    read_tb_now(now);
    do begin
      next += period;
      epoch_at = longint'(next);
    end while (epoch_at < now + 2000 || epoch_at % 256 < 40 || epoch_at % 256 > 216);
    b1 = (epoch_at >> 8) + 1;
    k1 = 256 * b1 + 200;
    target = 256 * b1 + 160;
    tic_at(k1);
    plan.push_back(make_plan(k1, 1));

    wait_index(256 * b1 - 64);
    tb_top_meas.hold_loop_input(1);

    // Once port 1 has completed block b1 - 1, the loop term of the pass over b1 is known
    wait (smp_edges[1] > edge_of(1, 256 * b1 + 8));
    for (int p = 0; p < NP; p++) feed_upto(p, smp_edges[p]);
    term = loop_code_term(held[1], b1);
    runners[held[0]].run(fe.ports, b1 - 1);
    foreach (held[k])
      check(runners[held[k]].dumps.size() != 0 && runners[held[k]].dumps[$].index >> 8 == b1 - 1,
            $sformatf("testbench: channel %0d has no dump in block %0d", held[k], b1 - 1));
    check(term != 0, $sformatf("testbench: channel %0d has no loop code term for the CONFIG stop", held[1]));
    words = make_cmd(OP_RATE, held[1], target, 0, term[47] ? 48'h0 : 48'h7FFF_FFFF_FFFF, 0, 0, 0, 0, 4'b0000);
    send_cmd(words, $sformatf("RATE with a code rate in use past half a chip before the tic on channel %0d", held[1]));
    note($sformatf("channels %0d and %0d dump at %0d, the tic at %0d, channel %0d stops on the code rate at %0d",
                   held[0], held[1], epoch_at, k1, held[1], target));
    wait_tic_count(1);

    // Released once port 1 has written past the overrun of the tic's block
    wait (smp_edges[1] > edge_of(1, 256 * (b1 + 4) + 48));
    tb_top_meas.hold_loop_input(0);
    foreach (held[k]) begin
      overrun_valid[held[k]] = 1;
      overrun_block[held[k]] = b1;
      runners[held[k]].stop_valid = 1;
      runners[held[k]].stop_block = b1 - 1;
      run_settle[held[k]].push_back(256 * b1);
      cmds.running[held[k]] = 0;
    end

    wait_index(256 * (b1 + 7));
    rd(ch_reg(held[1], REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_CONFIG && !value[10],
          $sformatf("channel %0d CH_STATE 0x%h, expected stopped with CONFIG", held[1], value));
    rd(ch_reg(held[0], REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_OVERRUN && value[10],
          $sformatf("channel %0d CH_STATE 0x%h, expected stopped with OVERRUN", held[0], value));
    foreach (free[k]) begin
      rd(ch_reg(free[k], REG_CH_STATE), value);
      check(value[0] == 1 && !value[10], $sformatf("channel %0d CH_STATE 0x%h, expected running", free[k], value));
    end
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_OVERRUN] && value[IRQ_CFG_ERROR],
          $sformatf("IRQ_STATUS 0x%h, expected OVERRUN and CFG_ERROR", value));
    fire_tic(256 * (b1 + 8) + 64, 1);
    wait_index(256 * (b1 + 12));
    check_all();
  endtask

  // Clock of port p stops right after the edge that captures sample index - 1, so W[p] stays at
  // index. The edge count at the stop is kept for the port's return.
  task stop_clock_at(int p, longint unsigned index);
    wait (smp_edges[p] > edge_of(p, index - 1));
    smp_run[p] = 0;
    clock_stop_edge[p] = smp_edges[p];
  endtask

  // Write index of port p from the edges since its anchor
  function longint unsigned index_now(int p);
    return anchor_w[p] + (smp_edges[p] - anchor_edge[p]);
  endfunction

  task wait_port_down(int p, int max_cycles = 4000);
    bit [31:0] status;
    longint unsigned limit;
    limit = cycle + longint'(max_cycles);
    do begin
      rd(port_reg(p, REG_PORT_STATUS), status);
      if (cycle > limit) begin
        fail($sformatf("port %0d still up after %0d cycles without samples", p, max_cycles));
        return;
      end
    end while (status[0]);
  endtask

  // Every port is down: the time base holds and the tic closes without a port coming back
  task check_all_down(longint unsigned k, longint unsigned held, string what);
    longint unsigned now;
    bit [31:0] value;
    read_tb_now(now);
    check(now == held, $sformatf("%s: time base at %0d with every port down, expected it held at %0d", what, now,
                                 held));
    rd(REG_TB_STATUS, value);
    check(value[2] == 0, $sformatf("%s: TB_STATUS 0x%h, LIVE set with every port down", what, value));
    check_closed(k, what);
    for (int p = 0; p < NP; p++) begin
      rd(port_reg(p, REG_PORT_STATUS), value);
      check(value[0] == 0, $sformatf("testbench: %s: port %0d up while the tic was to close", what, p));
    end
  endtask

  // Runs ended by their port going down, after their pass over block last; the design flushes
  // their queues
  task port_stop(int ch, longint unsigned last);
    bit [31:0] value;
    rd(ch_reg(ch, REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_PORT,
          $sformatf("channel %0d CH_STATE 0x%h with its port down, expected stopped with PORT", ch, value));
    runners[ch].stop_valid = 1;
    runners[ch].stop_block = last;
    port_stopped[ch] = 1;
    run_settle[ch].push_back(256 * last);
    cmds.running[ch] = 0;
    cmds.queue[ch].delete();
    cmds.newest_valid[ch] = 0;
  endtask

  // Commands given so far are the only ones the tic's gathering can have seen
  function void gathered(grd_tic_plan entry);
    for (int ch = 0; ch < NC; ch++) entry.cmds_known[ch] = runners[ch].cmds.size();
  endfunction

  // Port p comes back at the held time base: its first new sample gets index, so the model's
  // buffer goes on without a gap
  task resume_port(int p, longint unsigned index);
    feed_upto(p, clock_stop_edge[p]);
    fe.ports[p].go_down();
    fe.ports[p].come_up(index);
    anchor_edge[p] = clock_stop_edge[p];
    anchor_w[p] = index;
    smp_run[p] = 1;
    wait_port_up(p);
  endtask

  // W[p] read while every clock is held, against the port model
  task check_write_index(int p, string what);
    longint unsigned w[NP];
    smp_pause();
    read_write_indexes(32'h0, w);
    feed_upto(p, smp_edges[p]);
    check(w[p] == fe.ports[p].w, $sformatf("%s: W[%0d] is %0d, the model has %0d", what, p, w[p], fe.ports[p].w));
    smp_resume();
  endtask

  // Both ports back, every channel not in keep started again, and a tic measured as usual
  task after_return(bit keep[NC]);
    longint unsigned now;
    wr(REG_TB_CTRL, 32'h10);
    read_tb_now(now);
    for (int ch = 0; ch < NC; ch++)
      if (!keep[ch]) begin
        send_cmd(start_words(ch, ((now + 600) & ~64'd3) + 32 * ch, 0.0), $sformatf("START again on channel %0d", ch));
        cmds.running[ch] = 1;
      end
    read_tb_now(now);
    fire_tic(((now + 2500) & ~64'hFF) + 64, 1);
    wait_index(plan[plan.size()-1].index + 2000);
    check_all();
    check(meas_drops == 0, $sformatf("%0d measurement records dropped with an empty ring", meas_drops));
    check(meas.tics[meas.tics.size()-1].members.num() == NC,
          $sformatf("testbench: the tic after the return has %0d members, expected %0d",
                    meas.tics[meas.tics.size()-1].members.num(), NC));
  endtask

  // Both sample clocks stop with W = K, so the tic fires and the time base holds at it. Both
  // ports go down, their running channels stop without notes and a START queued on port 0 before
  // the tic waits. The tic closes with no member. Port 0 comes back at K, four samples above the
  // queued START, whose pass therefore overruns, and a START accepted then lands in the tic's
  // block. Neither gives a record.
  task case_all_down();
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned target;
    bit skip[NC];
    grd_tic_plan entry;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 128;
    foreach (skip[ch]) skip[ch] = ch == 20 || ch == 22;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    wait_index(k1 - 1500);
    send_cmd(start_words(20, k1 - 4, 0.0), "START before the tic on channel 20 (port 0)");
    cmds.running[20] = 1;
    tic_at(k1);
    entry = make_plan(k1, 1);
    plan.push_back(entry);

    fork
      stop_clock_at(0, k1);
      stop_clock_at(1, k1);
    join
    wait_tic_count(1);
    wait_port_down(0);
    wait_port_down(1);
    check_all_down(k1, k1, "both clocks stopped at the tic");

    entry.port_down(0, b1, 0);
    entry.port_down(1, b1, 0);
    gathered(entry);
    for (int ch = 0; ch < NC; ch++) if (!skip[ch]) port_stop(ch, b1 - 1);

    resume_port(0, k1);
    read_tb_now(now);
    target = (now + 40) & ~64'd3;
    check(target < 256 * (b1 + 1) - 32, $sformatf("testbench: port 0 back at %0d, too late for the tic's block", now));
    send_cmd(start_words(22, target, 0.0), "START in the tic's block on channel 22 after port 0 came back");
    cmds.running[22] = 1;

    smp_run[1] = 1;
    wait_samples(0, 300);
    reanchor_port(1, clock_stop_edge[1]);
    check_write_index(0, "port 0 back at the held time base");
    note($sformatf("both ports down with the time base held at the tic %0d, port 0 back at it", k1));
    begin
      bit [31:0] value;
      rd(ch_reg(20, REG_CH_STATE), value);
      check(value[0] == 0 && value[3:1] == STOP_OVERRUN && value[10],
            $sformatf("channel 20 CH_STATE 0x%h, expected its START below the come-up index overrun", value));
    end

    skip[20] = 0;
    after_return(skip);
    check(meas.tics[0].members.num() == 0,
          $sformatf("testbench: the model gives the tic %0d members, expected none", meas.tics[0].members.num()));
  endtask

  // Port 1 runs ahead of the time base, passes K and stops first, then port 0 stops with
  // W = K. Port 1 goes down while port 0 still holds the time base at K, so no port ever had T
  // past K and the tic closes with no member once port 0 is down too. Port 0 comes back at K and
  // port 1 after the time base has passed every index that it wrote.
  task case_all_down_ahead();
    localparam real FAST_PERIOD = 1.0e9 / 95.0e6;
    longint unsigned base;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned ahead;
    longint unsigned stopped_index;
    bit skip[NC];
    bit [31:0] value;
    grd_tic_plan entry;

    begin_run(base);
    wait_samples(0, 100);
    hold_reference(800, FAST_PERIOD);
    wait_samples(0, 10);
    anchor_from_model();
    ahead = fe.ports[1].w - fe.ports[0].w;
    check(ahead > 80 && ahead < 200, $sformatf("testbench: port 1 is %0d samples ahead after the hold", ahead));
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 128;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    wait_index(k1 - 1500);
    tic_at(k1);
    entry = make_plan(k1, 1);
    plan.push_back(entry);

    stop_clock_at(1, k1 + 60);
    stopped_index = index_now(0);
    check(stopped_index + 20 < k1,
          $sformatf("testbench: port 0 at %0d when port 1 stopped past the tic", stopped_index));
    stop_clock_at(0, k1);
    wait_tic_count(1);
    wait_port_down(1);
    rd(port_reg(0, REG_PORT_STATUS), value);
    check(value[0] == 1, "testbench: port 0 went down before port 1");
    wait_port_down(0);
    check_all_down(k1, k1, "port 1 stopped past the tic, port 0 at it");

    entry.port_down(0, b1, 0);
    entry.port_down(1, (k1 + 60) >> 8, 0);
    gathered(entry);
    for (int ch = 0; ch < NC; ch++) port_stop(ch, b1 - 1);

    resume_port(0, k1);
    wait_index(k1 + 200);
    smp_run[1] = 1;
    wait_samples(0, 300);
    reanchor_port(1, clock_stop_edge[1]);
    check_write_index(0, "port 0 back at the held time base");
    note($sformatf("port 1 stopped %0d samples past the tic %0d, port 0 at it", 60, k1));

    after_return(skip);
    check(meas.tics[0].members.num() == 0,
          $sformatf("testbench: the model gives the tic %0d members, expected none", meas.tics[0].members.num()));
  endtask

  // Port 1 falls behind, then port 0 stops past K and goes down first: its channels give PORT
  // notes and the time base fails over to port 1, below K. Port 1 goes down too, and its channels
  // still give notes because T had passed K since the tic. With every port down a second tic is
  // written at the held time base, which closes with no member. Port 1 comes back there, and a
  // START at K accepted then makes no member of the closed tic.
  task case_all_down_failover();
    longint unsigned base;
    longint unsigned now;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned k2;
    longint unsigned behind;
    bit skip[NC];
    bit [31:0] value;
    grd_tic_plan entry;
    grd_tic_plan held;

    begin_run(base);
    smp_run[1] = 0;
    repeat (1500) @(posedge clk);
    smp_run[1] = 1;
    wait_samples(1, 10);
    behind = index_now(0) - index_now(1);
    check(behind > 100 && behind < 160, $sformatf("testbench: port 1 is %0d samples behind after the hold", behind));
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 128;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    wait_index(k1 - 1500);
    tic_at(k1);
    entry = make_plan(k1, 1);
    plan.push_back(entry);

    // Port 1 stops some 24 samples after port 0, so port 0 goes down first
    stop_clock_at(0, k1 + 60);
    k2 = (index_now(1) + 27) & ~64'd3;
    check(k2 + 8 < k1, $sformatf("testbench: port 1 would stop at %0d, not below the tic", k2));
    stop_clock_at(1, k2);
    wait_tic_count(1);
    wait_port_down(0);
    read_tb_now(now);
    rd(port_reg(1, REG_PORT_STATUS), value);
    check(value[0] == 1, "testbench: port 1 went down before the time base was read");
    check(now == k2, $sformatf("time base at %0d after port 0 went down, expected port 1's index %0d", now, k2));
    wait_port_down(1);
    check_all_down(k1, k2, "port 0 stopped past the tic, port 1 below it");

    entry.port_down(0, (k1 + 60) >> 8, 1);
    entry.port_down(1, k2 >> 8, 1);
    for (int ch = 0; ch < NC; ch++) port_stop(ch, (cfgs[ch].port == 0 ? (k1 + 60) >> 8 : k2 >> 8) - 1);

    // A tic at the held time base with every port down
    tic_at(k2);
    held = make_plan(k2, 1);
    held.port_down(0, (k1 + 60) >> 8, 0);
    held.port_down(1, k2 >> 8, 0);
    plan.push_back(held);
    wait_tic_count(2);
    check_all_down(k2, k2, "tic written at the held time base");
    gathered(entry);
    gathered(held);

    resume_port(1, k2);
    read_tb_now(now);
    check(now + 12 < k1, $sformatf("testbench: port 1 back at %0d, too late for a START at the tic", now));
    send_cmd(start_words(1, k1, 0.0), "START at the closed tic on channel 1 after port 1 came back");
    cmds.running[1] = 1;
    skip[1] = 1;

    wait_index(k1 + 200);
    smp_run[0] = 1;
    wait_samples(1, 300);
    reanchor_port(0, clock_stop_edge[0]);
    check_write_index(1, "port 1 back at the held time base");
    note($sformatf("port 0 stopped past the tic %0d, port 1 at %0d", k1, k2));

    after_return(skip);
    begin
      int port_notes;
      port_notes = 0;
      foreach (meas.tics[0].members[ch])
        if (meas.tics[0].members[ch].flags[MFLAG_NOTE] && meas.tics[0].members[ch].reason == STOP_PORT) port_notes++;
      check(port_notes == NC && meas.tics[0].members.num() == NC,
            $sformatf("testbench: the model gives the tic %0d members, %0d of them PORT notes, expected %0d",
                      meas.tics[0].members.num(), port_notes, NC));
      check(meas.tics[1].members.num() == 0,
            $sformatf("testbench: the model gives the held tic %0d members, expected none",
                      meas.tics[1].members.num()));
    end
  endtask

  // Port 0's sample clock stops for a number of core cycles, well inside the port watchdog,
  // while port 1 runs at the given period
  // Ring 1 threshold: with RPTR held, each measured tic of 24 running channels adds 25 records
  // (24 members and the closing record). A threshold of 0 never sets IRQ_MEAS_RING, one record
  // above the fill leaves it clear, a fill that passes it or lands on it exactly sets it, and a
  // cleared cause stays clear without an advance.
  task case_ring_thresh();
    localparam int unsigned TIC_BYTES = (NC + 1) * 16 * MEAS_BEATS;
    longint unsigned base;
    longint unsigned b1;
    longint unsigned fill;
    bit skip[NC];
    bit [31:0] value;

    begin_run(base);
    b1 = (base + 7000) >> 8;
    foreach (skip[ch]) skip[ch] = 0;
    start_channels(base, 64, skip);
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(ring_reg(RING_MEAS, REG_RING_THRESH), 0);
    wr(REG_TB_CTRL, 32'h10);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, 32'd1 << IRQ_MEAS_RING);
    fill = 0;

    for (int k = 0; k < 4; k++) begin
      // Thresholds of 0, one record above two tics, the same, and exactly one tic after the read
      if (k == 1) wr(ring_reg(RING_MEAS, REG_RING_THRESH), 2 * TIC_BYTES + 16 * MEAS_BEATS);
      if (k == 3) begin
        meas_ring_consume();
        fill = 0;
        wr(ring_reg(RING_MEAS, REG_RING_THRESH), TIC_BYTES);
        rd_expect(ring_reg(RING_MEAS, REG_RING_THRESH), TIC_BYTES, "RING_THRESH of ring 1");
        rd(REG_IRQ_STATUS, value);
        check(value[IRQ_MEAS_RING] == 0,
              $sformatf("IRQ_MEAS_RING set by a threshold write or a read without an advance (IRQ_STATUS 0x%h)", value));
      end
      fire_tic(256 * (b1 + 4 * k) + 64, 1);
      wait_index(256 * (b1 + 4 * k + 3) - 128);
      repeat (2000) @(posedge clk);
      fill += TIC_BYTES;
      rd_expect(ring_reg(RING_MEAS, REG_RING_WPTR), 32'((meas_ring.rptr + fill) % (1 << MEAS_LOG2)),
                $sformatf("ring 1 WPTR after tic %0d", k));
      rd(REG_IRQ_STATUS, value);
      case (k)
        0, 1: begin
          check(value[IRQ_MEAS_RING] == 0,
                $sformatf("tic %0d: IRQ_MEAS_RING set with the fill %0d below the threshold (IRQ_STATUS 0x%h)", k,
                          fill, value));
          check(irq === 1'b0, $sformatf("tic %0d: o_irq high with only IRQ_MEAS_RING enabled and clear", k));
        end
        default: begin
          check(value[IRQ_MEAS_RING] == 1,
                $sformatf("tic %0d: IRQ_MEAS_RING clear with the fill %0d at or above the threshold (IRQ_STATUS 0x%h)",
                          k, fill, value));
          check(irq === 1'b1, $sformatf("tic %0d: o_irq low with IRQ_MEAS_RING set and enabled", k));
        end
      endcase
      if (k == 2) begin
        wr(REG_IRQ_STATUS, 32'd1 << IRQ_MEAS_RING);
        repeat (400) @(posedge clk);
        rd(REG_IRQ_STATUS, value);
        check(value[IRQ_MEAS_RING] == 0,
              $sformatf("IRQ_MEAS_RING set again without an advance (IRQ_STATUS 0x%h)", value));
        check(irq === 1'b0, "o_irq still high after IRQ_MEAS_RING was cleared");
      end
    end
    rd_expect(ring_reg(RING_MEAS, REG_RING_DROPS), 0, "RING_DROPS of ring 1");
    check_all();
  endtask

  // A write to a frozen shadow: channel 17 has its epoch 8 samples before the tic, so its switch
  // sample is one code period later. A shadow write in between is refused with SLVERR, counted in
  // FROZEN_WRITES, sets IRQ_FROZEN_WRITE and leaves the shadow as it was. After the switch the
  // channel is no longer frozen and the same write is taken.
  task case_frozen_write();
    longint unsigned base;
    longint unsigned b1;
    longint unsigned k1;
    longint unsigned t_lo;
    longint unsigned t_hi;
    longint unsigned period;
    bit skip[NC];
    bit [31:0] value;
    bit [31:0] frozen_int;
    bit [1:0] resp;
    grd_tb_cfg_t next;
    int switches;

    cfgs[17].track = TRACK_BJ;
    cfgs[17].ctrl = CTRL_VECTOR;
    cfgs[17].int_epochs = 1;
    write_shadow(17, cfgs[17]);
    cmds.shadow[17] = to_shadow(cfgs[17]);

    begin_run(base);
    b1 = (base + 7000) >> 8;
    k1 = 256 * b1 + 128;
    period = longint'(real'(cfgs[17].len) / sat_rho[17 % 8]);
    foreach (skip[ch]) skip[ch] = ch == 17;
    start_channels(base, 64, skip);
    begin
      longint unsigned t0;
      bit [127:0] span;
      bit [127:0] moved;
      bit [63:0] phase;
      grd_cmd_words_t start;
      t0 = base + 800 + 4 * (37 * 17 % 97) + 64 * 17;
      start = start_words(17, t0, 0.0);
      span = 128'(cfgs[17].len) << 48;
      moved = 128'({start[7][15:0], start[6]}) * 128'(k1 - 8 - t0);
      phase = 64'((span - moved % span) % span);
      {start[13], start[12]} = phase;
      send_cmd(start, "START of channel 17 with an epoch 8 samples before the tic");
      cmds.running[17] = 1;
    end
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);

    // Arm a switch to the double estimator once the START's pass has taken the old shadow
    wait_index(k1 - 1500);
    next = cfgs[17];
    next.track = TRACK_DE;
    next.shift = (cfgs[17].shift + 3) % 8;
    for (int j = 0; j < TAPS; j++) next.sc_ofs[j] = (j - 3) * 32;
    write_shadow(17, next);
    frozen_int = cfg_word(next, 'h0C);
    wr(REG_COMMIT_ARM, 32'd1 << 17);
    rd_expect(REG_COMMIT_ARM, 32'd1 << 17, "COMMIT_ARM0 before the tic");
    rd_expect(REG_COMMIT_FROZEN, 0, "COMMIT_FROZEN0 before the tic");
    rd_expect(REG_FROZEN_WRITES, 0, "FROZEN_WRITES before the tic");
    runners[17].commit_valid = 1;
    runners[17].commit_tic   = k1;
    runners[17].commit_cfg   = to_chan_cfg(next);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, 32'd1 << IRQ_FROZEN_WRITE);

    // Inside the frozen window
    fire_tic(k1, 1);
    read_tb_now(t_lo);
    rd_expect(REG_COMMIT_FROZEN, 32'd1 << 17, "COMMIT_FROZEN0 after the tic");
    tb_top_meas.axil_write(cfg_reg(17, 'h0C), frozen_int + 4, resp);
    read_tb_now(t_hi);
    check(resp == AXI_RESP_SLVERR, $sformatf("write to the frozen shadow of channel 17 answered %0d", resp));
    rd_expect(REG_FROZEN_WRITES, 1, "FROZEN_WRITES after the refused write");
    rd_expect(cfg_reg(17, 'h0C), frozen_int, "CFG_INT of channel 17 after the refused write");
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_FROZEN_WRITE] == 1, $sformatf("IRQ_FROZEN_WRITE not set (IRQ_STATUS 0x%h)", value));
    check(irq === 1'b1, "o_irq low with IRQ_FROZEN_WRITE set and enabled");
    wr(REG_IRQ_STATUS, 32'd1 << IRQ_FROZEN_WRITE);
    repeat (4) @(posedge clk);
    check(irq === 1'b0, "o_irq still high after IRQ_FROZEN_WRITE was cleared");

    // Well after the switch sample the shadow takes writes again
    wait_index(k1 + 2 * period + 1024);
    rd_expect(REG_COMMIT_FROZEN, 0, "COMMIT_FROZEN0 after the switch");
    tb_top_meas.axil_write(cfg_reg(17, 'h0C), frozen_int, resp);
    check(resp == AXI_RESP_OKAY, $sformatf("write to channel 17's shadow after the switch answered %0d", resp));
    rd_expect(REG_FROZEN_WRITES, 1, "FROZEN_WRITES after the accepted write");
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_FROZEN_WRITE] == 0, $sformatf("IRQ_FROZEN_WRITE set by an accepted write (IRQ_STATUS 0x%h)", value));
    wait_index(k1 + 2 * period + 2048);
    check_all();

    // The refused write lay between the tic and the switch sample of the model
    switches = 0;
    foreach (runners[17].dumps[k])
      if (runners[17].dumps[k].flags[DFLAG_COMMIT]) begin
        switches++;
        check(runners[17].dumps[k].index >= k1 && runners[17].dumps[k].index > t_hi + 256,
              $sformatf("testbench: switch sample %0d not after the refused write at %0d to %0d",
                        runners[17].dumps[k].index, t_lo, t_hi));
        check(runners[17].dumps[k].index < k1 + 2 * period,
              $sformatf("testbench: switch sample %0d after the accepted write", runners[17].dumps[k].index));
      end
    check(switches == 1, $sformatf("testbench: %0d commit dumps of channel 17 in the model", switches));
  endtask

  // Port 1 runs 6% slow with two channels on port 0 and one on port 1, and the first tic comes
  // 24,000 samples after the start. Port 1 goes down on drift each time it falls more than 256
  // samples behind T, so the tic never waits long for it and port 0's channels never overrun.
  // The channel on port 1 stops with PORT at the first down and starts again after the return
  // before the tic, so the tic has members on both ports.
  task case_drift_slow();
    localparam real SLOW_RATIO = 1.06;
    int on_ref[2] = '{0, 2};
    int on_slow = 1;
    longint unsigned base;
    longint unsigned k1;
    longint unsigned now;
    bit [31:0] value;

    ordered_feed = 1;
    foreach (on_ref[k]) cfgs[on_ref[k]].int_epochs = 1;
    cfgs[on_slow].int_epochs = 1;
    for (int ch = 0; ch <= 2; ch++) begin
      write_shadow(ch, cfgs[ch]);
      cmds.shadow[ch] = to_shadow(cfgs[ch]);
    end
    begin_run(base);
    smp_period[1] = smp_period[1] * SLOW_RATIO;
    foreach (on_ref[k]) send_cmd(start_words(on_ref[k], base + 800 + 40 * k, 0.0), $sformatf("START channel %0d",
                                                                                         on_ref[k]));
    send_cmd(start_words(on_slow, base + 880, 0.0), $sformatf("START channel %0d on the slow port", on_slow));
    for (int ch = 0; ch <= 2; ch++) cmds.running[ch] = 1;
    meas_ring_setup(MEAS_BASE, MEAS_LOG2, 1);
    wr(REG_TB_CTRL, 32'h10);
    k1 = (base + 24_000) & ~64'd3;
    tic_at(k1);
    plan.push_back(make_plan(k1, 1));

    // Four drift downs lie before the restart and none between it and the tic
    wait_index(base + 23_100);
    tb_top_meas.smp_pause();
    tb_top_meas.check_port_model(32'h10, "before the tic");
    note($sformatf("port 1 went down %0d times, up at %0d, W %0d against T %0d", fe.ports[1].down_count,
                   fe.ports[1].up_index[$], fe.ports[1].w, fe.time_now()));
    check(fe.ports[1].down_count >= 4, $sformatf("testbench: the model has %0d drift downs of port 1",
                                                  fe.ports[1].down_count));
    read_tb_now(now);
    send_cmd(start_words(on_slow, (now + 400) & ~64'd3, 0.0), $sformatf("START channel %0d again", on_slow));
    rd(ch_reg(on_slow, REG_CH_STATE), value);
    check(value[3:1] == STOP_PORT && value[10] == 0, $sformatf("channel %0d CH_STATE 0x%h before the tic, expected stopped with PORT",
                                                              on_slow, value));
    tb_top_meas.smp_resume();

    wait_tic_count(1);
    wait_index(k1 + 2000);
    foreach (on_ref[k]) begin
      rd(ch_reg(on_ref[k], REG_CH_STATE), value);
      check(value[0] == 1 && value[10] == 0, $sformatf("channel %0d CH_STATE 0x%h after the tic", on_ref[k], value));
    end
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_OVERRUN] == 0 && value[IRQ_PORT_DOWN] == 1,
          $sformatf("IRQ_STATUS 0x%h, expected PORT_DOWN and no OVERRUN", value));
    check_all();
    check(meas.tics.size() == 1 && meas.tics[0].members.exists(on_slow) && meas.tics[0].members.exists(on_ref[0]),
          "testbench: the tic has no member on one of the ports");
  endtask

  task hold_reference(int cycles, real period);
    smp_run[0] = 0;
    smp_period[1] = period;
    repeat (cycles) @(posedge clk);
    smp_period[1] = SMP_PERIOD / (1.0 + PPM * 1.0e-6);
    smp_run[0] = 1;
  endtask

  task run(string name);
    case (name)
      "snap": case_snap();
      "port_reset": case_port_down(0);
      "stopped_clock": case_port_down(1);
      "ring_full": case_ring_full();
      "ring_wrap": case_ring_wrap();
      "large": case_large();
      "steps": case_steps();
      "two_open": case_two_open();
      "same_block": case_same_block();
      "interleave": case_interleave();
      "meas_off": case_meas_off();
      "axi_error": case_axi_error();
      "queue_full": case_queue_full();
      "write_hold": case_write_hold();
      "hold_period": case_hold_period();
      "core_reset": case_core_reset();
      "stop_edge": case_stop_edge();
      "held_down": case_held_down();
      "port_notes": case_port_notes();
      "overrun_config": case_overrun_config();
      "all_down": case_all_down();
      "all_down_ahead": case_all_down_ahead();
      "all_down_failover": case_all_down_failover();
      "ring_thresh": case_ring_thresh();
      "frozen_write": case_frozen_write();
      "drift_slow": case_drift_slow();
      default: fail($sformatf("unknown case %s", name));
    endcase
  endtask
endclass
