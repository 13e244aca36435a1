// Measurement tics at the top level against the channel and measurement models; +CASE=<name> picks the case
module tb_top_meas;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam bit [31:0] MEAS_BASE = 32'h9000_0000;
  localparam int MEAS_LOG2 = 14;

  // Tics in the order they fired; a port that went down during the tic, with its first
  // incomplete block
  typedef struct {
    longint unsigned index;
    bit              measured;
    int              down_port;
    longint unsigned down_block;
  } grd_tic_plan_t;

  grd_meas_model   meas;
  grd_chan_model   scratch;
  grd_tic_plan_t   plan[$];
  longint unsigned stop_issued[NC];
  bit              consuming = 1;
  bit              consumer_running = 0;
  string           test_case;
  // Ring 1 error: AW number of the failing burst (-1 for none) and the cycle ENABLE was set again
  int              meas_err_num = -1;
  longint unsigned meas_reenable_cycle = 0;
  // Bursts logged before a core reset belong to the old ring
  int              meas_burst_from = 0;
  bit [31:0]       meas_drops;

  // Command queues of the check model hold every accepted target; those far behind the write
  // index have reached their passes
  function automatic void prune_queues(longint unsigned now);
    for (int ch = 0; ch < NC; ch++) begin
      longint unsigned kept[$];
      for (int k = 0; k < cmds.queue[ch].size(); k++) begin
        if (cmds.queue[ch][k] + 1024 > now) kept.push_back(cmds.queue[ch][k]);
      end
      cmds.queue[ch] = kept;
    end
  endfunction

  task automatic send_cmd(grd_cmd_words_t words, string what, bit expect_ok = 1);
    longint unsigned now;
    read_tb_now(now);
    prune_queues(now);
    send(words, what, expect_ok);
  endtask

  task automatic stop_channel(int ch, longint unsigned stop_block, longint unsigned settle);
    longint unsigned now;
    read_tb_now(now);
    stop_issued[ch] = now;
    send_cmd(make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0), $sformatf("STOP channel %0d", ch));
    runners[ch].stop_valid = 1;
    runners[ch].stop_block = stop_block;
    run_settle[ch].push_back(settle);
    cmds.running[ch] = 0;
  endtask

  // Fire a tic at k and wait for it
  task automatic fire_tic(longint unsigned k, bit measured, int down_port = -1, longint unsigned down_block = 0);
    grd_tic_plan_t entry;
    tic_at(k);
    entry.index = k;
    entry.measured = measured;
    entry.down_port = down_port;
    entry.down_block = down_block;
    plan.push_back(entry);
    wait_tic_count(plan.size());
  endtask

  // A tic written below the time base fires at once and is skipped
  task automatic late_tic();
    longint unsigned now;
    read_tb_now(now);
    fire_tic((now - 600) & ~64'd3, 0);
  endtask

  // Expected token of one channel for tic t, from its runner stopped before the tic's block
  function automatic void expect_member(int ch, grd_meas_tic t, int down_port, longint unsigned down_block);
    grd_chan_runner  r;
    longint unsigned b;
    longint unsigned last;
    longint unsigned run_start;
    bit              on_down;
    bit              pending;
    bit              stopping;
    bit              has_cmd;
    bit              was_running;
    pass_in_t        pin;
    grd_meas_rec     rec;
    int unsigned     reason;

    r = runners[ch];
    b = t.index >> 8;
    on_down = down_port >= 0 && cfgs[ch].port == down_port && down_block <= b;
    last = on_down ? down_block - 1 : b - 1;
    was_running = 0;
    if (last >= 1) begin
      r.run(fe.ports, last - 1);
      was_running = r.running;
    end
    r.run(fe.ports, last);
    if (r.cmds.size() == 0) return;
    has_cmd  = r.cmd_next < r.cmds.size() && (r.cmds[r.cmd_next].cmd.target >> 8) <= b;
    pending  = has_cmd && r.cmds[r.cmd_next].cmd.op == OP_START;
    stopping = r.stop_valid && r.stop_block <= last && !pending;

    if (on_down) begin
      if ((r.running && !stopping) || pending) t.add_note(ch, STOP_PORT);
      return;
    end
    // A stop in the pass before the tic's block, or a STOP written in the block period before the
    // tic, may take effect before or after the membership point. The last pass of the 24 on an
    // engine ends within a block period.
    if (!pending) begin
      if (!r.running) begin
        if (r.stop_valid && r.stop_block < last) begin
          if (stop_issued[ch] > t.index) t.add_note(ch, STOP_HOST);
          else if (stop_issued[ch] + 256 > t.index) t.add_optional(ch, STOP_HOST);
        end else if (was_running) begin
          t.add_optional(ch, r.upd_next.stop ? STOP_LOCK : STOP_CONFIG);
        end
        return;
      end
      if (stopping) begin
        if (stop_issued[ch] > t.index) t.add_note(ch, STOP_HOST);
        return;
      end
    end

    // The pass over the tic's block as the runner will set it up
    pin = '0;
    pin.ch = CH_W'(ch);
    pin.block = BLK_IDX_W'(b);
    pin.ctx = r.ctx;
    pin.cfg = r.cfg;
    if (has_cmd) begin
      pin.cmd_valid = 1;
      pin.cmd = r.cmds[r.cmd_next].cmd;
      if (pending) begin
        pin.cfg = r.cmds[r.cmd_next].cfg;
        pin.start_ofs = pin.cmd.target[7:0];
      end
    end
    if (r.upd_pending && !pending) begin
      pin.upd_valid = 1;
      pin.upd = r.upd_next;
    end
    if (r.commit_valid && 256 * (b + 1) > r.commit_tic) begin
      pin.commit_valid = 1;
      pin.commit_tic = r.commit_tic;
      pin.cfg_new = r.commit_cfg;
    end
    if (!grd_meas_model::snapshot(scratch, pin, t.index, rec, reason)) begin
      t.add_note(ch, reason);
      return;
    end

    // Loop fields from the run's last dump in a block before the tic's
    if (!pending) begin
      run_start = 0;
      for (int m = 0; m < r.cmd_next; m++) if (r.cmds[m].cmd.op == OP_START) run_start = r.cmds[m].cmd.target;
      for (int k = r.dumps.size() - 1; k >= 0; k--) begin
        if (r.dumps[k].index < 256 * b && r.dumps[k].index >= run_start) begin
          if (k < r.loops.size()) grd_meas_model::set_loop(rec, r.words0[k][15:0], r.loops[k].range);
          break;
        end
      end
    end
    t.add_snap(rec);
  endfunction

  // Independent of the channel model: a snapshot's carrier and code phases equal the START phase
  // plus the rate in use times the samples since, plus every step, with the loop terms and steps
  // taken from the channel's dump records (each from the pass after its record). In the slaved
  // modes the subcarrier is R times the epoch-extended code phase.
  function automatic string snapshot_invariant(int ch, grd_meas_rec rec);
    grd_chan_runner r;
    int start;
    bit [79:0] carr;
    bit [127:0] code;
    bit [127:0] span;
    bit [47:0] carr_cmd;
    bit [47:0] code_cmd;
    bit [47:0] carr_loop;
    bit [47:0] code_loop;
    bit [47:0] carr_rate;
    bit [47:0] code_rate;
    longint unsigned at;
    int next_rate;
    int next_rec;
    int last_rec;
    string s;

    r = runners[ch];
    start = -1;
    foreach (r.cmds[m]) if (r.cmds[m].cmd.op == OP_START && r.cmds[m].cmd.target <= rec.tic) start = m;
    if (start < 0) return " no START before the tic";
    carr = {32'h0, r.cmds[start].cmd.carr_phase};
    code = 128'(r.cmds[start].cmd.code_phase);
    carr_cmd = r.cmds[start].cmd.carr_rate;
    code_cmd = r.cmds[start].cmd.code_rate;
    carr_loop = 0;
    code_loop = 0;
    at = r.cmds[start].cmd.target;
    next_rate = start + 1;
    next_rec = 0;
    while (next_rec < got[ch].size() && got[ch][next_rec].index < at) next_rec++;
    last_rec = next_rec;
    while (last_rec < got[ch].size() && got[ch][last_rec].index <= rec.tic) last_rec++;

    forever begin
      longint unsigned t_rate;
      longint unsigned t_pass;
      longint unsigned t;
      bit is_pass;
      while (next_rate < r.cmds.size() && r.cmds[next_rate].cmd.op != OP_RATE) next_rate++;
      t_rate = (next_rate < r.cmds.size() && r.cmds[next_rate].cmd.target <= rec.tic) ?
          r.cmds[next_rate].cmd.target : 64'hFFFF_FFFF_FFFF_FFFF;
      t_pass = (next_rec < last_rec && 256 * ((got[ch][next_rec].index >> 8) + 1) <= rec.tic) ?
          256 * ((got[ch][next_rec].index >> 8) + 1) : 64'hFFFF_FFFF_FFFF_FFFF;
      if (t_rate == 64'hFFFF_FFFF_FFFF_FFFF && t_pass == 64'hFFFF_FFFF_FFFF_FFFF) break;
      is_pass = t_pass <= t_rate;
      t = is_pass ? t_pass : t_rate;
      carr_rate = carr_cmd + carr_loop;
      code_rate = code_cmd + code_loop;
      carr += {{32{carr_rate[47]}}, carr_rate} * 80'(t - at);
      code += 128'(code_rate) * 128'(t - at);
      at = t;
      if (is_pass) begin
        grd_dump_rec done;
        done = got[ch][next_rec];
        if (done.ctrl == CTRL_VECTOR || done.loop.vector) begin
          carr_loop = 0;
          code_loop = 0;
        end else begin
          carr_loop = done.loop.carr_rate_loop;
          code_loop = done.loop.code_rate_loop;
          if (!done.flags[DFLAG_COMMIT]) code += {{64{done.loop.code_step[63]}}, done.loop.code_step};
        end
        next_rec++;
      end else begin
        cmd_t c;
        c = r.cmds[next_rate].cmd;
        if (c.carr_step_en) carr += {{32{c.carr_phase[47]}}, c.carr_phase};
        if (c.code_step_en) code += {{64{c.code_phase[63]}}, c.code_phase};
        carr_cmd = c.carr_rate;
        code_cmd = c.code_rate;
        next_rate++;
      end
    end
    carr_rate = carr_cmd + carr_loop;
    code_rate = code_cmd + code_loop;
    carr += {{32{carr_rate[47]}}, carr_rate} * 80'(rec.tic - at);
    code += 128'(code_rate) * 128'(rec.tic - at);
    span = 128'(cfgs[ch].len) << 48;

    s = "";
    if (carr != {rec.carr_cycles, rec.carr_phase})
      s = {s, $sformatf(" carrier %h, start plus increments %h", {rec.carr_cycles, rec.carr_phase}, carr)};
    if (32'(code / span) != rec.epoch || 62'(code % span) != rec.code_phase)
      s = {s, $sformatf(" code %0d:%h, start plus increments %0d:%h", rec.epoch, rec.code_phase, 32'(code / span),
                        62'(code % span))};
    if (rec.carr_rate != carr_rate) s = {s, $sformatf(" carrier rate %h, expected %h", rec.carr_rate, carr_rate)};
    if (rec.track != TRACK_DE) begin
      bit [63:0] slaved;
      slaved = 64'(cfgs[ch].boc_ratio) * 64'(code);
      if ({rec.sc_count, rec.sc_phase} != slaved)
        s = {s, $sformatf(" slaved subcarrier %h, R C_ext gives %h", {rec.sc_count, rec.sc_phase}, slaved)};
    end
    return s;
  endfunction

  // Expected records of every tic, the dump records of every channel, then the measurement ring
  task automatic check_all(int complete_from = 0, int close_from = 0);
    longint unsigned now;
    longint unsigned w_end[NP];
    bit [31:0] value;
    bit [31:0] drops;
    string faults[$];
    int snaps;
    int notes;
    int loops;
    int checked;

    read_tb_now(now);
    repeat (3000) @(posedge clk);
    consuming = 0;
    ring_consume();
    meas_ring_consume();

    for (int p = 0; p < NP; p++) feed_upto(p, smp_edges[p]);
    foreach (plan[i]) begin
      grd_meas_tic t;
      t = meas.fired(plan[i].index, plan[i].measured);
      if (t == null) continue;
      for (int ch = 0; ch < NC; ch++) expect_member(ch, t, plan[i].down_port, plan[i].down_block);
      snaps = 0;
      notes = 0;
      loops = 0;
      foreach (t.members[ch]) begin
        if (t.members[ch].flags[MFLAG_SNAP]) snaps++;
        else notes++;
        if (t.members[ch].flags[MFLAG_LOOP]) loops++;
      end
      note($sformatf("model: tic %0d (#%0d): %0d members, %0d snapshots (%0d with loop fields), %0d notes, %0d skipped, %0d optional",
                     t.index, t.count, t.members.num(), snaps, loops, notes, t.skipped, t.optional.num()));
      foreach (t.members[ch])
        if (!t.members[ch].flags[MFLAG_SNAP]) note($sformatf("model: tic %0d channel %0d note %0d", t.index, ch,
                                                            t.members[ch].reason));
      foreach (t.optional[ch]) note($sformatf("model: tic %0d channel %0d optional note %0d", t.index, ch,
                                              t.optional[ch].reason));
    end

    run_models(w_end);
    for (int ch = 0; ch < NC; ch++) compare_channel(ch, 256 * ((now >> 8) - 3));
    note($sformatf("%0d dump records checked", ring_records));

    // The model's snapshots and the design's against the invariant
    checked = 0;
    foreach (meas.tics[i])
      foreach (meas.tics[i].members[ch])
        if (meas.tics[i].members[ch].flags[MFLAG_SNAP]) begin
          string difference;
          difference = snapshot_invariant(ch, meas.tics[i].members[ch]);
          if (difference != "")
            fail($sformatf("model snapshot of channel %0d at tic %0d:%s", ch, meas.tics[i].index, difference));
          checked++;
        end
    foreach (meas_got[k])
      if (meas_got[k].flags[MFLAG_SNAP] && meas_got[k].ch < NC) begin
        string difference;
        difference = snapshot_invariant(meas_got[k].ch, meas_got[k]);
        if (difference != "")
          fail($sformatf("snapshot record of channel %0d at tic %0d:%s", meas_got[k].ch, meas_got[k].tic, difference));
        checked++;
      end
    note($sformatf("%0d snapshots checked against start plus increments", checked));

    // Bursts of ring 1: one record each, in ring order from the base. After an error response the
    // bursts already issued go on at the following slots, and once ENABLE is set again the writer
    // starts over at the failing slot.
    begin
      int k;
      int lost;
      bit failing;
      longint unsigned ptr;
      longint unsigned fail_ptr;
      k = 0;
      lost = 0;
      failing = 0;
      ptr = 0;
      fail_ptr = 0;
      foreach (mem_bursts[b]) begin
        if (b < meas_burst_from || mem_bursts[b].id != RING_MEAS) continue;
        if (failing && mem_bursts[b].cycle > meas_reenable_cycle) begin
          failing = 0;
          ptr = fail_ptr;
        end
        check(mem_bursts[b].addr == meas_ring.base + 32'(ptr % (1 << meas_ring.size_log2)) &&
              mem_bursts[b].beats == MEAS_BEATS,
              $sformatf("measurement burst %0d at 0x%h with %0d beats, expected at offset 0x%h", k, mem_bursts[b].addr,
                        mem_bursts[b].beats, ptr % (1 << meas_ring.size_log2)));
        if (int'(mem_bursts[b].num) == meas_err_num) begin
          failing = 1;
          fail_ptr = ptr;
        end
        if (failing) lost++;
        ptr += 16 * MEAS_BEATS;
        k++;
      end
      check(meas_err_num < 0 || lost > 0, "testbench: the failing measurement burst is not in the log");
      check(k == meas_got.size() + lost,
            $sformatf("%0d measurement bursts for %0d records read and %0d lost to the error", k, meas_got.size(),
                      lost));

      rd_expect(REG_TIC_COUNT, meas.fired_count, "TIC_COUNT");
      rd(ring_reg(RING_MEAS, REG_RING_DROPS), drops);
      meas_drops = drops;
      meas.check_stream(meas_got, drops, faults, complete_from, close_from, lost);
      foreach (faults[k]) fail($sformatf("measurement ring: %s", faults[k]));
      note($sformatf("%0d measurement records read, %0d dropped, %0d lost, %0d tics measured of %0d", meas_got.size(),
                     drops, lost, meas.tics.size(), meas.fired_count));
    end
    foreach (meas_got[k]) if (k < 4 || meas_got[k].is_close()) note($sformatf("record %0d: %s", k, meas_got[k].show()));
    rd(ring_reg(RING_MEAS, REG_RING_STATUS), value);
    check(value[0] == 0, $sformatf("measurement ring status 0x%h", value));

    // Where a record's loop fields differ, say whether they follow the design's own dump record
    foreach (meas_got[k])
      if (meas_got[k].flags[MFLAG_LOOP] && meas_got[k].ch < NC) begin
        grd_meas_tic t;
        int ch;
        ch = meas_got[k].ch;
        t  = meas.find(meas_got[k].tic);
        if (t == null || !t.members.exists(ch)) continue;
        if (t.members[ch].loop_word0 == meas_got[k].loop_word0 && t.members[ch].rho == meas_got[k].rho) continue;
        for (int d = 0; d < got[ch].size(); d++) begin
          if (got[ch][d].loop.range == meas_got[k].rho && got[ch][d].loop_word0[15:0] == meas_got[k].loop_word0)
            note($sformatf("tic %0d channel %0d: loop fields are those of the design's dump record at %0d", t.index,
                           ch, got[ch][d].index));
        end
      end
  endtask

  task automatic start_channels(longint unsigned base, int spacing, bit skip[NC]);
    for (int ch = 0; ch < NC; ch++)
      if (!skip[ch]) begin
        send_cmd(start_words(ch, base + 800 + 4 * (37 * ch % 97) + spacing * ch, (ch % 4 == 3) ? 0.4 : 0.0),
                 $sformatf("START channel %0d", ch));
        cmds.running[ch] = 1;
      end
  endtask

  task automatic begin_run(output longint unsigned base);
    meas = new();
    scratch = new(image);
    foreach (stop_issued[ch]) stop_issued[ch] = 0;
    anchor_ports();
    base = (anchor_w[0] + 3) & ~64'd3;
    consuming = 1;
    consumer_running = 1;
    fork
      begin
        while (consuming) begin
          repeat (3000) @(posedge clk);
          if (consuming) ring_consume();
        end
        consumer_running = 0;
      end
    join_none
  endtask

  // Commands, starts, stops and a commit around the tic, a skipped tic of each kind, a tic on a
  // block start and two tics close together
  task automatic case_snap();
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

    // First measured tic, a STOP after its membership point and one after its snapshot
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

  // Port 1 goes down during an open tic: by a reset after the membership point, or by a stopped
  // sample clock before its write index reaches the tic
  task automatic case_port_down(bit stopped_clock);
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
    // The notes of the port's channels come together and may overflow the assembler's eight
    // records, so the tic may lose member records but never its closing record
    plan.push_back('{k1, 1, 1, down_index >> 8});
    note($sformatf("%s on port 1 at index %0d, tic at %0d", what, down_index, k1));

    // Channels on port 1 stopped with PORT; the queued START is flushed while the port is down
    for (int ch = 0; ch < NC; ch++)
      if (cfgs[ch].port == 1) begin
        run_settle[ch].push_back(256 * (b1 - 1));
        cmds.running[ch] = 0;
      end
    send_cmd(make_cmd(OP_STOP, 21, 0, 0, 0, 0, 0, 0, 0), "STOP of channel 21 while its port is down");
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
    check_all(1, 0);
  endtask

  // The tic with a port down closes while the port is still down
  task automatic check_closed(longint unsigned k, string what);
    bit found;
    repeat (4000) @(posedge clk);
    meas_ring_consume();
    found = 0;
    foreach (meas_got[r]) if (meas_got[r].is_close() && meas_got[r].tic == k) found = 1;
    check(found, $sformatf("%s: tic %0d not closed while the port is down (%0d records)", what, k, meas_got.size()));
  endtask

  // Ring of 63 records left unread over three tics of 25 records, then freed for a fourth
  task automatic case_ring_full();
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

  // All 96 channels of the large build on one tic in mid-block and one on a block start
  task automatic case_large();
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
  function automatic bit [47:0] loop_code_term(int ch, longint unsigned b);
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
  task automatic case_steps();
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
  task automatic case_two_open();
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

  // Measurements off: with TIC_EN clear no tic fires, with ring 1 disabled tics fire and are
  // skipped; neither offers a record, and the channels' dumps match the model throughout
  task automatic case_meas_off();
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
    plan.push_back('{(now + 400) & ~64'd3, 0, -1, 0});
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
  task automatic case_axi_error();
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

  // Ring 1 held by the memory while every token of a tic arrives: the assembler keeps eight
  // member records and drops the rest, the closing record waits and counts every member
  task automatic case_queue_full();
    longint unsigned base;
    longint unsigned b1;
    bit skip[NC];
    int members;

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
    check_all(1, 0);

    // The assembler keeps its eight records; how many more the writer holds in front of the bus
    // is not specified, so only a drop is required of the rest
    members = meas.tics[0].members.num();
    check(meas_drops > 0 && int'(meas_drops) <= members - 8,
          $sformatf("%0d records dropped with %0d member records held back, expected 1 to %0d", meas_drops, members,
                    members - 8));
  endtask

  // Core reset while a tic is open: no closing record for it, and the block measures again
  task automatic case_core_reset();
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

  initial begin
    watchdog_cycles = 600_000;
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "snap";
    #1;
    e2e_init(0);
    case (test_case)
      "snap": case_snap();
      "port_reset": case_port_down(0);
      "stopped_clock": case_port_down(1);
      "ring_full": case_ring_full();
      "large": case_large();
      "steps": case_steps();
      "two_open": case_two_open();
      "meas_off": case_meas_off();
      "axi_error": case_axi_error();
      "queue_full": case_queue_full();
      "core_reset": case_core_reset();
      default: fail($sformatf("unknown case %s", test_case));
    endcase
    finish_test();
  end
endmodule
