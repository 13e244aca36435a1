// Host steps, expected tokens and record checks of the measurement tests

// The cases are class methods because Verilator compiles each method as a function of its own,
// while it expands a module task into every caller, which made one initial block too large to
// compile. Each host step below therefore calls its harness task from this one place.
class grd_meas_checks;

  // Host steps
  task rd(input bit [15:0] addr, output bit [31:0] data);
    tb_top_meas.rd(addr, data);
  endtask

  task wr(input bit [15:0] addr, input bit [31:0] data);
    tb_top_meas.wr(addr, data);
  endtask

  task rd_expect(input bit [15:0] addr, input bit [31:0] expected, input string what,
                 input bit [31:0] mask = 32'hFFFF_FFFF);
    tb_top_meas.rd_expect(addr, expected, what, mask);
  endtask

  task read_tb_now(output longint unsigned now);
    tb_top_meas.read_tb_now(now);
  endtask

  task wait_index(longint unsigned index, int max_cycles = 400_000);
    tb_top_meas.wait_index(index, max_cycles);
  endtask

  task wait_tic_count(int unsigned count, int max_cycles = 200_000);
    tb_top_meas.wait_tic_count(count, max_cycles);
  endtask

  task tic_at(longint unsigned k);
    tb_top_meas.tic_at(k);
  endtask

  task write_shadow(int ch, grd_tb_cfg_t c);
    tb_top_meas.write_shadow(ch, c);
  endtask

  task meas_ring_setup(bit [31:0] base, int unsigned size_log2, bit enable = 1);
    tb_top_meas.meas_ring_setup(base, size_log2, enable);
  endtask

  task meas_ring_consume(bit free = 1);
    tb_top_meas.meas_ring_consume(free);
  endtask

  // Command queues of the check model hold every accepted target; those far behind the write
  // index have reached their passes
  function void prune_queues(longint unsigned now);
    for (int ch = 0; ch < NC; ch++) begin
      longint unsigned kept[$];
      for (int k = 0; k < cmds.queue[ch].size(); k++) begin
        if (cmds.queue[ch][k] + 1024 > now) kept.push_back(cmds.queue[ch][k]);
      end
      cmds.queue[ch] = kept;
    end
  endfunction

  task send_cmd(grd_cmd_words_t words, string what, bit expect_ok = 1);
    longint unsigned now;
    read_tb_now(now);
    prune_queues(now);
    send(words, what, expect_ok);
  endtask

  // The STOP is taken with the time base between the values read before and after it
  task stop_channel(int ch, longint unsigned stop_block, longint unsigned settle);
    longint unsigned now;
    read_tb_now(now);
    stop_t_lo[ch] = now;
    send_cmd(make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0), $sformatf("STOP channel %0d", ch));
    read_tb_now(now);
    stop_t_hi[ch] = now;
    port_stopped[ch] = 0;
    runners[ch].stop_valid = 1;
    runners[ch].stop_block = stop_block;
    run_settle[ch].push_back(settle);
    cmds.running[ch] = 0;
  endtask

  function grd_tic_plan make_plan(longint unsigned k, bit measured, int down_port = -1,
                                  longint unsigned down_block = 0, bit down_past_tic = 1);
    grd_tic_plan entry;
    entry = new(k, measured);
    if (down_port >= 0) entry.port_down(down_port, down_block, down_past_tic);
    return entry;
  endfunction

  // Fire a tic at k and wait for it
  task fire_tic(longint unsigned k, bit measured, int down_port = -1, longint unsigned down_block = 0,
                bit down_past_tic = 1);
    tic_at(k);
    plan.push_back(make_plan(k, measured, down_port, down_block, down_past_tic));
    wait_tic_count(plan.size());
  endtask

  // A tic written below the time base fires at once and is skipped
  task late_tic();
    longint unsigned now;
    read_tb_now(now);
    fire_tic((now - 600) & ~64'd3, 0);
  endtask

  // Expected token of one channel for tic t, from its runner run up to the tic's block. A channel
  // that stops before that block is a member only when the stop was a STOP or its port going down,
  // taken after the time base passed the tic.
  function void expect_member(int ch, grd_meas_tic t, grd_tic_plan tic_plan);
    grd_chan_runner  r;
    longint unsigned b;
    longint unsigned last;
    longint unsigned run_start;
    int              port;
    int              known;
    bit              on_down;
    bit              pending;
    bit              host_stop;
    bit              has_cmd;
    pass_in_t        pin;
    grd_meas_rec     rec;
    int unsigned     reason;

    r = runners[ch];
    b = t.index >> 8;
    port = cfgs[ch].port;
    on_down = tic_plan.down[port] && tic_plan.down_block[port] <= b;
    last = on_down ? tic_plan.down_block[port] - 1 : b - 1;
    r.run(fe.ports, last);
    known = (tic_plan.cmds_known[ch] < 0) ? r.cmds.size() : tic_plan.cmds_known[ch];
    if (known == 0) return;
    has_cmd   = r.cmd_next < known && (r.cmds[r.cmd_next].cmd.target >> 8) <= b;
    pending   = has_cmd && r.cmds[r.cmd_next].cmd.op == OP_START;
    host_stop = r.stop_valid && r.stop_block <= last && !port_stopped[ch];

    // An overrun in the pass over the tic's block is a note even where the pass also stops on the
    // code rate; one in an earlier pass ends the run before the tic
    if (overrun_valid[ch] && overrun_block[ch] <= b) begin
      if (overrun_block[ch] == b) t.add_note(ch, STOP_OVERRUN);
      return;
    end

    // Stops before the pass over the tic's block, and a START still queued when its port went down
    if (!pending && host_stop) begin
      if (stop_t_lo[ch] > t.index) t.add_note(ch, STOP_HOST);
      else if (stop_t_hi[ch] > t.index)
        fail($sformatf("testbench: STOP of channel %0d taken with the time base between %0d and %0d, around tic %0d",
                       ch, stop_t_lo[ch], stop_t_hi[ch], t.index));
      return;
    end
    if (on_down) begin
      if (r.running && !pending && tic_plan.down_past_tic[port]) t.add_note(ch, STOP_PORT);
      return;
    end
    if (!pending && !r.running) return;
    if (pending && r.cmds[r.cmd_next].cmd.target > t.index && (!r.running || host_stop)) return;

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
  function string snapshot_invariant(int ch, grd_meas_rec rec);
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
  // Dump records that a long write hold drops at the loop engine's FIFO: each record read is then
  // compared with the model's dump of the same index
  bit dump_drops_allowed = 0;

  function void compare_present(int ch);
    int k;
    k = 0;
    foreach (got[ch][g]) begin
      grd_dump_rec expected;
      string difference;
      while (k < runners[ch].dumps.size() && runners[ch].dumps[k].index < got[ch][g].index) k++;
      if (k == runners[ch].dumps.size() || runners[ch].dumps[k].index != got[ch][g].index) begin
        fail($sformatf("channel %0d: dump record at %0d, which the model does not have", ch, got[ch][g].index));
        return;
      end
      expected = new();
      expected.from_rec(runners[ch].record(k));
      difference = got[ch][g].diff(expected);
      if (difference != "") begin
        fail($sformatf("channel %0d record at %0d (got/expected):%s", ch, got[ch][g].index, difference));
        return;
      end
    end
  endfunction

  task check_all(int complete_from = 0, int close_from = 0);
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

    if (ordered_feed) feed_in_order();
    else for (int p = 0; p < NP; p++) feed_upto(p, smp_edges[p]);
    foreach (plan[i]) begin
      grd_meas_tic t;
      t = meas.fired(plan[i].index, plan[i].measured);
      if (t == null) continue;
      for (int ch = 0; ch < NC; ch++) expect_member(ch, t, plan[i]);
      snaps = 0;
      notes = 0;
      loops = 0;
      foreach (t.members[ch]) begin
        if (t.members[ch].flags[MFLAG_SNAP]) snaps++;
        else notes++;
        if (t.members[ch].flags[MFLAG_LOOP]) loops++;
      end
      note($sformatf("model: tic %0d (#%0d): %0d members, %0d snapshots (%0d with loop fields), %0d notes, %0d skipped",
                     t.index, t.count, t.members.num(), snaps, loops, notes, t.skipped));
      foreach (t.members[ch])
        if (!t.members[ch].flags[MFLAG_SNAP]) note($sformatf("model: tic %0d channel %0d note %0d", t.index, ch,
                                                            t.members[ch].reason));
    end

    if (ordered_feed) run_models_in_order(w_end);
    else run_models(w_end);
    for (int ch = 0; ch < NC; ch++)
      if (dump_drops_allowed) compare_present(ch);
      else compare_channel(ch, 256 * ((now >> 8) - 3));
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

  task start_channels(longint unsigned base, int spacing, bit skip[NC]);
    for (int ch = 0; ch < NC; ch++)
      if (!skip[ch]) begin
        send_cmd(start_words(ch, base + 800 + 4 * (37 * ch % 97) + spacing * ch, (ch % 4 == 3) ? 0.4 : 0.0),
                 $sformatf("START channel %0d", ch));
        cmds.running[ch] = 1;
      end
  endtask

  task begin_run(output longint unsigned base);
    meas = new();
    scratch = new(image);
    foreach (stop_t_lo[ch]) begin
      stop_t_lo[ch] = 0;
      stop_t_hi[ch] = 0;
      overrun_valid[ch] = 0;
      port_stopped[ch] = 0;
    end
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
endclass
