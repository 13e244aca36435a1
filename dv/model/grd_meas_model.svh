// Measurement snapshots, tic membership and the measurement ring's record stream

// One measured tic: its member records by channel and its closing record
class grd_meas_tic;
  bit [63:0] index;
  bit [31:0] count;
  int unsigned skipped;
  grd_meas_rec members[int];

  function new(bit [63:0] index, bit [31:0] count, int unsigned skipped);
    this.index   = index;
    this.count   = count;
    this.skipped = skipped;
  endfunction

  function grd_meas_rec header(int unsigned ch, int flag);
    grd_meas_rec rec;
    rec = new();
    rec.tic = index;
    rec.tic_count = count;
    rec.ch = 7'(ch);
    rec.flags[flag] = 1'b1;
    return rec;
  endfunction

  function void add_note(int unsigned ch, int unsigned reason);
    grd_meas_rec rec;
    rec = header(ch, MFLAG_NOTE);
    rec.reason = 3'(reason);
    members[ch] = rec;
  endfunction

  function void add_snap(grd_meas_rec rec);
    rec.tic = index;
    rec.tic_count = count;
    members[rec.ch] = rec;
  endfunction

  function grd_meas_rec closing();
    grd_meas_rec rec;
    rec = header(MEAS_CLOSE_CH, MFLAG_CLOSE);
    rec.members = 8'(members.num());
    foreach (members[ch]) begin
      if (members[ch].flags[MFLAG_SNAP]) rec.snaps++;
      else rec.notes++;
    end
    rec.skipped = (skipped > 255) ? 8'd255 : 8'(skipped);
    return rec;
  endfunction
endclass

class grd_meas_model;
  grd_meas_tic tics[$];
  int unsigned fired_count;
  int unsigned skipped;

  function new();
    fired_count = 0;
    skipped = 0;
  endfunction

  // Every tic counts in TIC_COUNT; a measured one opens, a skipped one is counted by the next
  function grd_meas_tic fired(bit [63:0] index, bit measured);
    grd_meas_tic t;
    fired_count++;
    if (!measured) begin
      skipped++;
      return null;
    end
    t = new(index, 32'(fired_count), skipped);
    skipped = 0;
    tics.push_back(t);
    return t;
  endfunction

  function grd_meas_tic find(bit [63:0] index);
    foreach (tics[k]) if (tics[k].index == index) return tics[k];
    return null;
  endfunction

  // State of a channel at tic index k, from its pass over the block that holds k. m is a scratch
  // channel model. The pass is set up like the engine's: a START, or the stored context with the
  // pending loop update, then RATE targets and a commit switch up to k. Returns 0 with the note
  // reason when the pass gives no snapshot. A START above k is a START note here; the caller
  // decides whether the channel was running, without which it is no member.
  static function bit snapshot(grd_chan_model m, pass_in_t pin, bit [63:0] k, output grd_meas_rec rec,
                               output int unsigned reason);
    bit [SMP_IDX_W-1:0] n;
    bit                 is_start;
    bit                 is_rate;
    bit                 closes;
    bit                 switch_now;
    bit                 epoch_here;
    bit                 switched;
    int                 first;

    rec = null;
    reason = 0;
    is_start = pin.cmd_valid && pin.cmd.op == OP_START;
    is_rate = pin.cmd_valid && pin.cmd.op == OP_RATE;
    if (is_start && pin.cmd.target > k) begin
      reason = MEAS_NOTE_START;
      return 0;
    end

    if (is_start) begin
      m.start(pin.cmd, pin.cfg, pin.ctx.cfg_ver);
      m.prev_valid = 0;
      first = int'(pin.start_ofs);
    end else begin
      m.load_ctx(pin.ctx, pin.cfg);
      m.prev_epoch = m.epoch - ((m.code < 64'(m.code_rate())) ? 1 : 0);
      m.prev_valid = 1;
      if (pin.upd_valid) m.apply_update(pin.upd);
      m.hold_vector_loop();
      first = 0;
    end
    if (m.code_rate_invalid()) begin
      reason = STOP_CONFIG;
      return 0;
    end

    switched = 0;
    for (int offset = first; offset < BLOCK_SAMPLES; offset++) begin
      n = {pin.block, 8'h00} + SMP_IDX_W'(offset);
      if (n > k) break;
      if (is_rate && n == pin.cmd.target) begin
        m.apply_rate(pin.cmd);
        if (m.code_rate_invalid()) begin
          reason = STOP_CONFIG;
          return 0;
        end
      end

      // Integration close and commit switch, as in the pass
      epoch_here = m.prev_valid && $signed(m.epoch - m.prev_epoch) > 0;
      closes = $signed(m.epoch - m.dump_epoch) >= $signed({22'b0, m.cfg.int_epochs});
      switch_now = 0;
      if (pin.commit_valid && !switched && n >= pin.commit_tic) begin
        if (!pin.cfg_new.align_en) switch_now = closes;
        else switch_now = epoch_here && m.ovl_idx == pin.cfg_new.align_res;
      end
      if (closes || switch_now) m.dump_epoch = m.epoch;
      if (switch_now) begin
        m.switch_cfg(pin.cfg_new);
        switched = 1;
      end

      if (n == k) begin
        rec = new();
        rec.ch = 7'(pin.ch);
        rec.flags[MFLAG_SNAP] = 1'b1;
        rec.cfg_ver = m.cfg_ver;
        rec.track = 2'(m.cfg.track);
        rec.code_phase = m.code[61:0];
        rec.epoch = m.epoch;
        rec.ovl_idx = m.ovl_idx;
        rec.sc_count = m.sc[63:48];
        rec.sc_phase = m.sc[47:0];
        rec.carr_cycles = m.carr[79:48];
        rec.carr_phase = m.carr[47:0];
        rec.carr_rate = m.carr_rate();
        return 1;
      end
      m.prev_epoch = m.epoch;
      m.prev_valid = 1;
      m.advance();
    end
    $fatal(1, "snapshot: tic %0d is not in block %0d after sample %0d", k, pin.block, first);
    return 0;
  endfunction

  // Loop fields of a snapshot from the loop dump; without one LOOP stays clear
  static function void set_loop(grd_meas_rec rec, bit [15:0] word0, bit [63:0] rho);
    rec.flags[MFLAG_LOOP] = 1'b1;
    rec.loop_word0 = word0;
    rec.rho = rho;
    rec.flags[MFLAG_AV] = word0[13];
    rec.flags[MFLAG_CL] = word0[11];
    rec.flags[MFLAG_PL] = word0[10];
  endfunction

  // Check the records read from the ring against the open tics. Member records of a tic may come
  // in any order but all before its closing record, and closing records follow tic order. With no
  // record dropped every tic must be complete, and otherwise those from complete_from on; tics
  // from close_from on must have their closing record. Records written, dropped and lost
  // (issued to a ring that an error response then stopped) must add up to those offered. Returns
  // one line per fault.
  function void check_stream(grd_meas_rec got[$], int unsigned drops, ref string faults[$],
                             input int complete_from = 0, input int close_from = 0,
                             input int unsigned lost = 0);
    bit          closed[int];
    bit          seen[int];
    int          last_closed;
    int unsigned offered;
    int          t;
    grd_meas_rec expected;
    string       difference;

    last_closed = -1;
    foreach (got[r]) begin
      t = -1;
      foreach (tics[k]) if (tics[k].index == got[r].tic) t = k;
      if (t < 0) begin
        faults.push_back($sformatf("record %0d is for tic %0d, which was not measured: %s", r, got[r].tic,
                                   got[r].show()));
        continue;
      end
      if (got[r].ch == MEAS_CLOSE_CH) begin
        if (closed.exists(t)) faults.push_back($sformatf("tic %0d closed twice", tics[t].index));
        // An earlier closing record may have been dropped where the ring lost records
        for (int k = last_closed + 1; k < t; k++)
          if ((drops == 0 && lost == 0) || k >= close_from)
            faults.push_back($sformatf("tic %0d closed while tic %0d was still open", tics[t].index, tics[k].index));
        closed[t] = 1;
        last_closed = t;
        expected = tics[t].closing();
      end else begin
        if (closed.exists(t))
          faults.push_back($sformatf("record of channel %0d after the closing record of tic %0d", got[r].ch,
                                     tics[t].index));
        if (seen.exists(t * 128 + int'(got[r].ch)))
          faults.push_back($sformatf("tic %0d: two records for channel %0d", tics[t].index, got[r].ch));
        seen[t * 128 + int'(got[r].ch)] = 1;
        if (!tics[t].members.exists(got[r].ch)) begin
          faults.push_back($sformatf("tic %0d: record for channel %0d, which is no member: %s", tics[t].index,
                                     got[r].ch, got[r].show()));
          continue;
        end
        expected = tics[t].members[got[r].ch];
      end
      difference = got[r].diff(expected);
      if (difference != "")
        faults.push_back($sformatf("tic %0d channel %0d (got/expected):%s", tics[t].index, got[r].ch, difference));
    end

    offered = 0;
    foreach (tics[k]) offered += tics[k].members.num() + 1;
    foreach (tics[k]) begin
      if ((drops == 0 && lost == 0) || k >= close_from)
        if (!closed.exists(k)) faults.push_back($sformatf("tic %0d has no closing record", tics[k].index));
      if ((drops == 0 && lost == 0) || k >= complete_from) begin
        string missing;
        missing = "";
        foreach (tics[k].members[ch]) if (!seen.exists(k * 128 + ch)) missing = {missing, $sformatf(" %0d", ch)};
        if (missing != "")
          faults.push_back($sformatf("tic %0d: no record for member channels%s", tics[k].index, missing));
      end
    end
    if (got.size() + drops + lost != offered)
      faults.push_back($sformatf("%0d records written, %0d dropped and %0d lost, the model offers %0d", got.size(),
                                 drops, lost, offered));
  endfunction
endclass
