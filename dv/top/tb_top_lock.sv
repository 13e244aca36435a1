// Lock supervisor at the top: bit and symbol synchronization and an aligned long integration,
// loss of lock with its reacquisition request and the search it starts, and the ambiguity flag
// through a sub-chip false lock
module tb_top_lock;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_loop_top.svh"

  localparam bit [15:0] REG_LOCK_STATUS = 16'h0C00;
  localparam bit [15:0] REG_LOCK_SYNC = 16'h0E00;
  localparam int IRQ_REACQ = 5;

  string case_name;

  task automatic run_for(int count);
    wait_samples(0, count);
  endtask

  function automatic bit [31:0] lock0_word(int cn0_log2, int pl_log2, int pl_on, int pl_off,
                                           int confirm);
    return {8'(confirm), 8'(pl_off), 8'(pl_on), 4'(pl_log2), 4'(cn0_log2)};
  endfunction

  function automatic bit [31:0] lock1_word(int cl_on, int cl_off, int fl_thr, int rj_limit);
    return {4'h0, 4'(rj_limit), 8'(fl_thr), 8'(cl_off), 8'(cl_on)};
  endfunction

  function automatic bit [31:0] loop2_word(int cn0_ofs, int bit_len, int bit_count, int loss_limit);
    return {8'(loss_limit), 1'b0, 6'(bit_count), 5'(bit_len), 12'(cn0_ofs)};
  endfunction

  function automatic bit [31:0] loop3_word(int fl_ratio, int sym_count);
    return {16'h0, 8'(sym_count), 8'(fl_ratio)};
  endfunction

  // CN0_OFS of an integration of the given samples, 10 log10(1 / T) in 0.1 dB
  function automatic int cn0_offset(real samples);
    return int'(100.0 * $log10(sample_rate() / samples));
  endfunction

  // Profile of a design with the lock words set
  task automatic lock_profile(int k, loop_design_t d, real samples, bit [31:0] lock0,
                              bit [31:0] lock1);
    bit [31:0] words[LOOP_PROFILE_WORDS];
    design_profile(d, samples, sample_rate(), words);
    words[14] = lock0;
    words[15] = lock1;
    write_profile(k, words);
  endtask

  task automatic read_lock_status(int ch, output bit [31:0] value);
    rd(REG_LOCK_STATUS + 16'(4 * ch), value);
  endtask

  task automatic read_lock_sync(int ch, output bit [31:0] value);
    rd(REG_LOCK_SYNC + 16'(4 * ch), value);
  endtask

  // Commit new configurations at a tic a little ahead
  task automatic commit(int ch, grd_tb_cfg_t next);
    longint unsigned now;
    longint unsigned tic_index;
    write_shadow(ch, next);
    read_tb_now(now);
    tic_index = (now + 600) & ~64'd3;
    wr(REG_TIC_NEXT_LO, tic_index[31:0]);
    wr(REG_TIC_NEXT_HI, tic_index[63:32]);
    wr(REG_COMMIT_ARM, 32'd1 << ch);
    wr(REG_TB_CTRL, 32'h10);
    runners[ch].commit_valid = 1;
    runners[ch].commit_tic = tic_index;
    runners[ch].commit_cfg = to_chan_cfg(next);
    cfgs[ch] = next;
    note($sformatf("commit armed for channel %0d at tic %0d", ch, tic_index));
  endtask

  // Signal code epoch (whole code periods since the generator's phase 0) at a record's index
  function automatic longint signal_epoch(int ch, grd_dump_rec r);
    return longint'($floor(true_code(chan_sat[ch], r.index) / real'(lsat[chan_sat[ch]].len) + 0.5));
  endfunction

  // Data transition inside coherent integration: started off the bit edge, bit sync found from
  // LOCK_STATUS, then a 20-epoch integration aligned to it
  task automatic case_bitsync();
    loop_design_t d;
    loop_design_t d_long;
    grd_tb_cfg_t c;
    grd_tb_cfg_t aligned;
    longint unsigned base;
    real samples;
    bit [31:0] status;
    int br;
    int expected_br;
    grd_dump_rec last;

    add_loop_sat(0,
                 '{
                     port: 0,
                     slot: 0,
                     len: 256,
                     boc_ratio: 0,
                     boc_cos: 0,
                     rho: 0.45,
                     doppler: 1200.0,
                     doppler_dot: 0.0,
                     data_epochs: 20
                 },
                 2.5);
    // Transitions on the first bits, so that the histogram fills within a few bits
    for (int b = 0; b < 8; b++) lgen[0].data[b] = b[0];
    samples = 256.0 / 0.45;
    d = default_design(samples, sample_rate());
    d_long = default_design(20.0 * samples, sample_rate());
    d_long.pll_bw = 0.03 * sample_rate() / (20.0 * samples);
    // Phase lock thresholds of 255 keep PL set, so the histogram depends on the data alone
    lock_profile(0, d, samples, lock0_word(3, 2, 255, 255, 4), lock1_word(30, 25, 0, 0));
    lock_profile(1, d_long, 20.0 * samples, lock0_word(3, 2, 255, 255, 4), lock1_word(30, 25, 0, 0
                 ));
    c = loop_cfg(0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    c.ovl_len = 20;
    c.loop[2] = loop2_word(cn0_offset(samples), 20, 2, 0);
    setup_loop_channel_cfg(0, 0, c);

    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    // Seven and a half epochs past a bit edge
    while (longint'($floor(true_code(0, base) / 256.0)) % 20 != 7) base += 4 * 142;
    send(loop_start(0, base, 300.0, 0.05, 0.0), "START channel 0");
    cmds.running[0] = 1;
    consume_loop();

    status = 0;
    for (int wait_count = 0; wait_count < 30 && !status[15]; wait_count++) begin
      run_for(4000);
      read_lock_status(0, status);
    end
    check(status[15], $sformatf("no bit sync in LOCK_STATUS (0x%h)", status));
    // BR stands still once BS is set, so a dump between the two reads does not change it
    read_lock_sync(0, status);
    check(status[14], $sformatf("no bit sync in LOCK_SYNC (0x%h)", status));
    br = int'(status[13:0]);
    repeat (8000) @(posedge clk);
    check(got[0].size() > 0, "no dump records before bit sync");
    if (got[0].size() == 0) return;
    last = got[0][got[0].size()-1];
    expected_br = int'((longint'(last.ovl_idx) - signal_epoch(0, last) % 20 + 40) % 20);
    note($sformatf(
         "bit sync: BR %0d, the generator's bits start at overlay index %0d", br, expected_br));
    check(br == expected_br, $sformatf(
          "BR %0d, the data bits start at overlay index %0d", br, expected_br));

    aligned = c;
    aligned.int_epochs = 20;
    aligned.align_en = 1;
    aligned.align_res = br;
    aligned.loop[0] = loop_word0(1, 1, 0, 0, 0, 0, 0, 0);
    commit(0, aligned);
    run_for(9 * 20 * 569);
    check_all_records();
    check_aligned_records(0, 20, 20, br, 6);
  endtask

  // Long dumps after an aligned commit close on symbol edges (signal epochs that are multiples of
  // period) at overlay index br. Where the signal carries data, every one carries the sign of the
  // bit it covers (up to the Costas sign), which also shows that no integration spans a bit edge.
  task automatic check_aligned_records(int ch, int period, int int_epochs, int br, int min_records);
    int  long_records;
    int  sign_ref;
    int  s;
    real epoch_samples;
    s = chan_sat[ch];
    epoch_samples = real'(lsat[s].len) / lsat[s].rho;
    long_records = 0;
    sign_ref = 0;
    for (int k = 1; k < got[ch].size(); k++) begin
      grd_dump_rec r;
      longint e;
      int sign_got;
      int sign_data;
      r = got[ch][k];
      if (real'(r.index - got[ch][k-1].index) < 0.5 * real'(int_epochs) * epoch_samples) continue;
      long_records++;
      e = signal_epoch(ch, r);
      check(e % period == 0 && int'(r.ovl_idx) == br, $sformatf(
            "record %0d: %0d-epoch dump closes at signal epoch %0d, overlay index %0d",
            k,
            int_epochs,
            e,
            r.ovl_idx
            ));
      sign_got  = r.tap_i[0][23] ? -1 : 1;
      sign_data = 1;
      if (lgen[s].data_epochs != 0)
        sign_data = lgen[s].data[((e/lgen[s].data_epochs)-1)%lgen[s].data.size()] ? -1 : 1;
      if (sign_ref == 0) sign_ref = sign_got * sign_data;
      check(sign_got * sign_data == sign_ref, $sformatf(
            "record %0d: prompt sign %0d against data bit sign %0d", k, sign_got, sign_data));
    end
    note($sformatf("%0d aligned %0d-epoch records after the commit", long_records, int_epochs));
    check(long_records >= min_records, $sformatf(
          "only %0d aligned %0d-epoch records", long_records, int_epochs));
  endtask

  // Random balanced overlay code. The product of the code with each of its shifts changes sign at
  // least four times per period, so every wrong alignment shows a sign change inside a symbol,
  // even where a data bit edge hides one.
  function automatic void overlay_code(int len, output bit code[]);
    code = new[len];
    for (int tries = 0; tries < 100000; tries++) begin
      int ones;
      bit usable;
      ones = 0;
      foreach (code[k]) code[k] = 0;
      while (ones < len / 2) begin
        int k;
        k = test_rng.range(0, len - 1);
        if (!code[k]) begin
          code[k] = 1;
          ones++;
        end
      end
      usable = 1;
      for (int shift = 1; shift < len && usable; shift++) begin
        int changes;
        changes = 0;
        for (int k = 0; k < len; k++)
        if ((code[k] ^ code[(k+shift)%len]) != (code[(k+len-1)%len] ^ code[(k+len-1+shift)%len]))
          changes++;
        if (changes < 4) usable = 0;
      end
      if (usable) return;
    end
    fail($sformatf("testbench: no overlay code of %0d chips meets the shift rule", len));
  endfunction

  // LOCK_STATUS as the lock supervisor leaves it after each of the model's dumps, from the loop
  // word 0 and beat 15 of its records (re-jump stops and losses are off in these cases)
  function automatic void model_lock_status(int ch, output bit [31:0] statuses[$]);
    statuses.delete();
    for (int k = 0; k < runners[ch].words0.size() && k < runners[ch].loops.size(); k++) begin
      bit [ 31:0] w;
      bit [127:0] b;
      w = runners[ch].words0[k];
      b = runners[ch].loops[k].lock_beat;
      statuses.push_back(
          {2'b00, w[31], w[30], b[67], b[64] && !b[65], b[65], b[35:32], 5'b0, w[15:0]});
    end
  endfunction

  // Symbol synchronization on an overlay code in the code RAM: the channel starts with OVL_EN and
  // a wrong OVL_OFFSET, the lock supervisor slips the overlay until symbol sync, and the host then
  // commits ALIGN_EN with ALIGN_RES = BR and an integration of whole overlay periods. The pilot
  // variant has a 20-chip overlay and integrates two periods; the data variant has a 10-chip
  // overlay with one data symbol per period and integrates one.
  localparam int OVL_SLOT = 9;

  task automatic case_symsync(bit with_data, bit long_overlay = 0);
    loop_design_t d;
    loop_design_t d_long;
    grd_tb_cfg_t c;
    grd_tb_cfg_t aligned;
    longint unsigned base;
    real samples;
    bit [31:0] status;
    bit [31:0] reads[$];
    bit [31:0] statuses[$];
    bit ovl[];
    int len;
    int int_epochs;
    int start_epoch;
    int slips_needed;
    int symbol_start;
    int br;
    int so;
    int sync_record;
    int slip_records;
    int next;

    len = long_overlay ? 40 : with_data ? 10 : 20;
    int_epochs = (with_data || long_overlay) ? len : 2 * len;
    add_loop_sat(0,
                 '{
                     port: 0,
                     slot: 0,
                     len: 256,
                     boc_ratio: 0,
                     boc_cos: 0,
                     rho: 0.45,
                     doppler: 1200.0,
                     doppler_dot: 0.0,
                     data_epochs: with_data ? len : 0
                 },
                 2.5);
    overlay_code(len, ovl);
    lgen[0].overlay = ovl;
    load_code(OVL_SLOT, ovl, image);
    samples = 256.0 / 0.45;
    d = default_design(samples, sample_rate());
    d_long = default_design(real'(int_epochs) * samples, sample_rate());
    d_long.pll_bw = 0.03 * sample_rate() / (real'(int_epochs) * samples);
    lock_profile(0, d, samples, lock0_word(3, 2, 255, 255, 4), lock1_word(30, 25, 0, 0));
    lock_profile(1, d_long, real'(int_epochs) * samples, lock0_word(3, 2, 255, 255, 4), lock1_word(
                 30, 25, 0, 0));
    c = loop_cfg(0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    c.ovl_en = 1;
    c.ovl_slot = OVL_SLOT;
    c.ovl_len = len;
    c.loop[2] = loop2_word(cn0_offset(samples), 0, 0, 0);
    c.loop[3] = loop3_word(0, 2);

    // The channel's epoch 0 is the signal's start_epoch, so OVL_OFFSET = start_epoch mod len
    // would be right; the trial offset needs slips_needed slips
    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    start_epoch = int'($floor((true_code(0, base) + 0.05) / 256.0));
    slips_needed = long_overlay ? test_rng.range(1, 3) : test_rng.range(len / 3, len - 1);
    c.ovl_offset = ((start_epoch - slips_needed) % len + len) % len;
    // The long overlay starts an epoch later until the symbol start is 32 or more, so that BR
    // needs more than five bits
    while (long_overlay && (len - c.ovl_offset) % len < 32) begin
      base += 4 * 142;
      start_epoch = int'($floor((true_code(0, base) + 0.05) / 256.0));
      c.ovl_offset = ((start_epoch - slips_needed) % len + len) % len;
    end
    symbol_start = (len - c.ovl_offset) % len;
    setup_loop_channel_cfg(0, 0, c);
    note($sformatf(
         "OVL_LEN %0d, OVL_OFFSET %0d, %0d slips to the signal's alignment",
         len,
         c.ovl_offset,
         slips_needed
         ));
    send(loop_start(0, base, 300.0, 0.05, 0.0), "START channel 0");
    cmds.running[0] = 1;
    consume_loop();

    status = 0;
    for (int wait_count = 0; wait_count < 80 && !status[28]; wait_count++) begin
      run_for(4000);
      read_lock_status(0, status);
      reads.push_back(status);
    end
    check(status[28] && status[15], $sformatf("no symbol sync in LOCK_STATUS (0x%h)", status));
    read_lock_sync(0, status);
    check(status[15] && status[14], $sformatf("no symbol sync in LOCK_SYNC (0x%h)", status));
    br = int'(status[13:0]);
    repeat (8000) @(posedge clk);

    // The first record with SS: BR, the slips and the alignment against the generator
    sync_record  = -1;
    slip_records = 0;
    for (int k = 0; k < got[0].size(); k++) begin
      if (got[0][k].loop_word0[31]) slip_records++;
      if (sync_record < 0 && got[0][k].loop_word0[30]) sync_record = k;
    end
    if (sync_record < 0) begin
      fail("no record with symbol sync");
      return;
    end
    begin
      grd_dump_rec r;
      longint e;
      r  = got[0][sync_record];
      e  = signal_epoch(0, r);
      so = int'(r.loop_word0[29:16]);
      note($sformatf(
           "symbol sync in record %0d: BR %0d, SO %0d after %0d slips, overlay index %0d at signal epoch %0d",
           sync_record,
           br,
           so,
           slip_records,
           r.ovl_idx,
           e
           ));
      check(br == symbol_start, $sformatf(
            "BR %0d, OVL_OFFSET %0d wipes index %0d with chip 0", br, c.ovl_offset, symbol_start));
      check(int'(r.loop.lock_beat[125:112]) == symbol_start, $sformatf(
            "record %0d: BR %0d in beat 15, the symbol starts at index %0d", sync_record,
            r.loop.lock_beat[125:112], symbol_start));
      check((int'(r.ovl_idx) + c.ovl_offset) % len == int'(e % len), $sformatf(
            "symbol sync with overlay index %0d wiping chip %0d of signal chip %0d",
            r.ovl_idx,
            (int'(r.ovl_idx) + c.ovl_offset) % len,
            e % len
            ));
      check(so == slips_needed, $sformatf("SO %0d, the signal needs %0d slips", so, slips_needed));
      check((longint'(r.epoch) + so) % len == r.ovl_idx, $sformatf(
            "SO %0d at epoch %0d against overlay index %0d", so, r.epoch, r.ovl_idx));
    end

    aligned = c;
    aligned.int_epochs = int_epochs;
    aligned.align_en = 1;
    aligned.align_res = br;
    aligned.loop[0] = loop_word0(1, 1, 0, 0, 0, 0, 0, 0);
    commit(0, aligned);
    run_for((long_overlay ? 6 : 8) * int_epochs * 569);
    check_all_records();
    check_aligned_records(0, len, int_epochs, br, long_overlay ? 4 : 6);

    // Every LOCK_STATUS read is the state after one of the model's dumps, in order
    model_lock_status(0, statuses);
    next = 0;
    foreach (reads[k]) begin
      if (reads[k] == 0 && next == 0) continue;
      while (next < statuses.size() && statuses[next] != reads[k]) next++;
      check(
          next < statuses.size(), $sformatf(
          "LOCK_STATUS read %0d (0x%h) is no state of the model after read %0d", k, reads[k], k - 1
          ));
      if (next >= statuses.size()) break;
    end
  endtask

  // A configuration and a profile already written
  task automatic setup_loop_channel_cfg(int ch, int s, grd_tb_cfg_t c);
    chan_sat[ch] = s;
    loop_used[ch] = 1;
    chan_samples[ch] = real'(lsat[s].len) / lsat[s].rho;
    cfgs[ch] = c;
    write_shadow(ch, c);
    cmds.shadow[ch] = to_shadow(c);
  endtask

  // The signal disappears: code lock is lost, the channel stops with reason LOCK and the
  // reacquisition request sets IRQ_REACQ
  task automatic case_loss();
    loop_design_t d;
    grd_tb_cfg_t c;
    longint unsigned base;
    real samples;
    bit [31:0] value;
    int locked;

    add_loop_sat(0,
                 '{
                     port: 0,
                     slot: 0,
                     len: 300,
                     boc_ratio: 0,
                     boc_cos: 0,
                     rho: 0.41,
                     doppler: 1800.0,
                     doppler_dot: 0.0,
                     data_epochs: 0
                 },
                 2.5);
    samples = 300.0 / 0.41;
    d = default_design(samples, sample_rate());
    // The C/N0 average (four dumps) falls below CL_OFF some 30 dumps after the signal is gone
    lock_profile(0, d, samples, lock0_word(2, 2, 60, 90, 4), lock1_word(45, 40, 0, 0));
    c = loop_cfg(0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    // Tap 7 two chips late as the noise correlator; loss after 32 dumps without code lock
    c.code_ofs[7] = -512;
    c.loop[2] = loop2_word(cn0_offset(samples), 0, 0, 2);
    setup_loop_channel_cfg(0, 0, c);
    wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);

    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    send(loop_start(0, base, 1000.0, 0.1, 0.0), "START channel 0");
    cmds.running[0] = 1;
    consume_loop();
    run_for(50_000);
    rd(REG_IRQ_STATUS, value);
    check(!value[IRQ_REACQ], "IRQ_REACQ set while the signal is present");

    lgen[0].amp = 0.0;
    note("signal removed");
    run_for(80_000);
    check_all_records();

    locked = 0;
    for (int k = 0; k < got[0].size(); k++) begin
      if (got[0][k].loop_word0[11]) locked++;
    end
    note($sformatf("%0d of %0d records with code lock", locked, got[0].size()));
    check(locked > 20, $sformatf(
          "only %0d records with code lock before the signal was removed", locked));
    rd(ch_reg(0, REG_CH_STATE), value);
    note($sformatf("CH_STATE 0x%h", value));
    check(!value[0] && value[3:1] == 3'(STOP_LOCK), $sformatf(
          "channel 0 CH_STATE 0x%h, expected stopped with reason LOCK", value));
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_REACQ], $sformatf("IRQ_REACQ not set (IRQ_STATUS 0x%h)", value));
    read_lock_status(0, value);
    note($sformatf("LOCK_STATUS 0x%h", value));
    check(value[25] && !value[26] && !value[11], $sformatf(
          "LOCK_STATUS 0x%h: expected loss of lock without code lock", value));
    check(value == loop_model.lock_status[0], $sformatf(
          "LOCK_STATUS 0x%h, the model's 0x%h", value, loop_model.lock_status[0]));
  endtask

  // Double estimator with its code started a sub-chip (half a chip) off and the subcarrier on the
  // signal: the combined range is a sub-chip out until the DLL and the corrections have put it
  // right, and the ambiguity flag must never be set meanwhile
  task automatic case_ambiguity();
    loop_design_t d;
    grd_tb_cfg_t c;
    longint unsigned base;
    real samples;
    int valid_records;
    int corrections;
    int off_records;
    int rejumps;

    add_loop_sat(0,
                 '{
                     port: 0,
                     slot: 0,
                     len: 256,
                     boc_ratio: 2,
                     boc_cos: 1,
                     rho: 0.1237,
                     doppler: -300.0,
                     doppler_dot: 0.0,
                     data_epochs: 0
                 },
                 2.5);
    samples = 256.0 / 0.1237;
    d = boc_design(samples, sample_rate());
    d.sc_slope = 4.0;
    d.alpha = 6554;
    // CONFIRM 4 (16 dumps) outlasts the seven updates that the difference filter needs
    lock_profile(0, d, samples, lock0_word(3, 2, 60, 90, 4), lock1_word(30, 25, 4, 0));
    c = loop_cfg(0, 0, TRACK_DE, CTRL_SCALAR, 64, 64, loop_word0(0, 1, 0, 0, 0, 0, 0, 1));
    // Side taps half a chip (one sub-chip) either side: in the false lock one of them sits on the
    // true peak and sees twice the prompt, in lock each sees half of it
    c.code_ofs[5] = 128;
    c.code_ofs[6] = -128;
    c.code_ofs[7] = -512;
    c.loop[2] = loop2_word(cn0_offset(samples), 0, 0, 0);
    c.loop[3] = 32'd48;
    setup_loop_channel_cfg(0, 0, c);

    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    send(loop_start(0, base, 300.0, 0.5, -1.0), "START channel 0");
    cmds.running[0] = 1;
    consume_loop();
    run_for(150_000);
    check_all_records();

    // The device's records and the model's expected ones, each on its own
    for (int source = 0; source < 2; source++) begin
      int count;
      valid_records = 0;
      corrections = 0;
      off_records = 0;
      rejumps = 0;
      count = (source == 0) ? got[0].size() : runners[0].dumps.size();
      for (int k = 0; k < count; k++) begin
        grd_dump_rec r;
        real combined;
        real range_err;
        if (source == 0) begin
          r = got[0][k];
        end else begin
          r = new();
          r.from_rec(runners[0].record(k));
        end
        if (r.loop.correction) corrections++;
        if (r.loop.lock_beat[67]) rejumps++;
        combined = real'(r.code_phase[61:48]) + real'(r.code_phase[47:0]) / TWO_48 +
                   real'(longint'(r.loop.range)) / TWO_48 / 2.0;
        range_err = 2.0 * wrap(true_code(0, r.index) - combined, 256.0);
        if (real_abs(range_err) >= 0.5) off_records++;
        if (r.loop_word0[13]) begin
          valid_records++;
          check(real_abs(range_err) < 0.5, $sformatf(
                "%s record %0d: ambiguity valid with the range %0.3f sub-chip off",
                (source == 0) ? "device" : "model",
                k,
                range_err
                ));
        end
      end
      note($sformatf(
           "%s: %0d re-jumps, %0d corrections, %0d records a sub-chip off, ambiguity valid in %0d of %0d records",
           (source == 0) ? "device" : "model",
           rejumps,
           corrections,
           off_records,
           valid_records,
           count
           ));
      check(rejumps >= 1, $sformatf(
            "%s: no re-jump out of the false lock", (source == 0) ? "device" : "model"));
      check(off_records >= 3, $sformatf(
            "testbench: only %0d records with the range a sub-chip off", off_records));
      check(valid_records >= 5, $sformatf(
            "%s: ambiguity valid in only %0d records",
            (source == 0) ? "device" : "model",
            valid_records
            ));
    end
  endtask

  // Acquisition side of the reacquisition case

  localparam int ACQ_FFT_N = SMALL_FFT_POINTS;
  localparam real BIN_HZ = 4.092e6 / real'(ACQ_FFT_N);
  localparam bit [15:0] REG_ACQ_CTRL = 16'h0A00;
  localparam bit [15:0] REG_ACQ_STATUS = 16'h0A08;
  localparam bit [15:0] REG_ACQ_REACQ_DROPS = 16'h0A4C;
  localparam bit [15:0] REG_ACQ_RECORDS = 16'h0A54;
  localparam bit [31:0] ACQ_RING_BASE = 32'h9000_0000;
  localparam int ACQ_RING_LOG2 = 12;

  grd_acq_model  acq_model;
  grd_acq_regs   acq_regs;
  grd_ring_model acq_ring;
  grd_acq_rec    acq_got[$];

  task automatic acq_ring_setup();
    acq_ring = new(RING_ACQ, 16 * ACQ_BEATS);
    acq_ring.base = ACQ_RING_BASE;
    acq_ring.size_log2 = ACQ_RING_LOG2;
    wr(ring_reg(RING_ACQ, REG_RING_CTRL), 32'(ACQ_RING_LOG2) << 8);
    wr(ring_reg(RING_ACQ, REG_RING_BASE), ACQ_RING_BASE);
    wr(ring_reg(RING_ACQ, REG_RING_CTRL), (32'(ACQ_RING_LOG2) << 8) | 32'h2);
    wr(ring_reg(RING_ACQ, REG_RING_CTRL), (32'(ACQ_RING_LOG2) << 8) | 32'h1);
  endtask

  task automatic acq_ring_read();
    bit [31:0] wptr;
    rd(ring_reg(RING_ACQ, REG_RING_WPTR), wptr);
    while (acq_ring.rptr != 64'(wptr)) begin
      grd_beat_t  beats[ACQ_BEATS];
      grd_acq_rec rec;
      for (int b = 0; b < ACQ_BEATS; b++) begin
        bit [31:0] addr;
        addr = (acq_ring.addr_of(acq_ring.rptr) + 32'(16 * b)) >> 4;
        beats[b] = mem_data.exists(addr) ? mem_data[addr] : '0;
      end
      rec = new();
      rec.unpack(beats);
      acq_got.push_back(rec);
      acq_ring.rptr = acq_ring.next(acq_ring.rptr);
    end
    wr(ring_reg(RING_ACQ, REG_RING_RPTR), 32'(acq_ring.rptr));
  endtask

  // Index of the port's next sample edge, never below its write index
  function automatic longint unsigned port_index(int p);
    return anchor_w[p] + (smp_edges[p] - anchor_edge[p]);
  endfunction

  // Expected search over the front-end model's buffer levels of the capture
  task automatic acq_expect(grd_acq_req r, bit code[], bit hit, output grd_acq_result res);
    int x_i[];
    int x_q[];
    longint unsigned span;
    for (int p = 0; p < NP; p++) feed_upto(p, smp_edges[p]);
    res  = null;
    span = acq_model.capture_span(r);
    x_i  = new[span];
    x_q  = new[span];
    for (longint unsigned k = 0; k < span; k++) begin
      smp_t s;
      if (!fe.ports[r.port].lookup(r.start + k, s)) begin
        fail("the front-end model has not written the capture");
        return;
      end
      x_i[k] = s.erased ? 0 : 2 * int'(s.i) - 15;
      x_q[k] = s.erased ? 0 : 2 * int'(s.q) - 15;
    end
    acq_model.decimate(r, x_i, x_q);
    res = acq_model.search(r, code, hit);
  endtask

  // One acquisition record against the model; a hand-off START goes through the command model
  task automatic acq_check_record(grd_acq_rec got_rec, grd_acq_req r, grd_acq_result res,
                                  string what, output bit started, output grd_cmd_words_t words);
    cmd_t cmd;
    bit issued;
    cmd_reject_e verdict;
    string difference;
    started = 0;
    issued  = got_rec.flags[ACQ_FLAG_START];
    verdict = REJ_NONE;
    if (issued) begin
      longint unsigned w[];
      bit port_up[];
      if (!acq_model.handoff(r, res, got_rec.target, cmd))
        fail($sformatf("%s: START issued with T - E too large", what));
      words = make_cmd(
          OP_START,
          int'(cmd.ch),
          cmd.target,
          cmd.carr_rate,
          cmd.code_rate,
          cmd.sc_rate,
          cmd.carr_phase,
          cmd.code_phase,
          cmd.sc_phase
      );
      w = new[NP];
      port_up = new[NP];
      foreach (w[p]) begin
        w[p] = got_rec.target - r.margin;
        port_up[p] = 1;
      end
      verdict = cmds.check(words, w, port_up);
      cmds.apply(words, verdict);
      started = verdict == REJ_NONE;
    end
    check(issued == (r.handoff_en && res.detect), $sformatf(
          "%s: START issued %0d, detect %0d", what, issued, res.detect));
    difference = got_rec.diff(acq_model.record(r, res, issued, got_rec.target, verdict));
    if (difference != "") fail($sformatf("%s: record (got/expected):%s", what, difference));
    note($sformatf(
         "%s: best tau %0d dop %0d power %0d, floor %0d, side test %0d/%0d, START %0d at %0d",
         what,
         res.peak_tau[0],
         res.peak_dop[0],
         res.peak_power[0],
         res.noise_floor,
         res.side_made,
         res.side_ok,
         issued,
         got_rec.target
         ));
  endtask

  // Decoy register values: a request that took any of them would show in the record
  task automatic acq_write_registers(grd_acq_req r);
    acq_regs.set_request(r);
    for (bit [11:0] offset = 12'hA00; offset <= 12'hA44; offset += 4) begin
      bit [31:0] value;
      if (offset == 12'hA04 || offset == 12'hA08) continue;
      void'(acq_regs.read(offset, value));
      wr({4'h0, offset}, value);
    end
  endtask

  // Lock stop seen by the host: interrupt, channel state and LOCK_STATUS, with the models brought
  // up to the stopping dump
  task automatic expect_lock_stop(int ch, bit loss, int queued, string what);
    longint unsigned w_end[NP];
    longint unsigned now;
    bit [31:0] value;
    run_models(w_end);
    read_tb_now(now);
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_REACQ] && !value[IRQ_ACQ_DONE], $sformatf("%s: IRQ_STATUS 0x%h", what, value));
    rd(ch_reg(ch, REG_CH_STATE), value);
    check(!value[0] && value[3:1] == 3'(STOP_LOCK) && value[9:8] == 0, $sformatf(
          "%s: CH_STATE 0x%h, expected stopped with reason LOCK", what, value));
    read_lock_status(ch, value);
    note($sformatf("%s: LOCK_STATUS 0x%h", what, value));
    check(value == loop_model.lock_status[ch], $sformatf(
          "%s: LOCK_STATUS 0x%h, the model's 0x%h", what, value, loop_model.lock_status[ch]));
    check(value[25] == loss && value[26] == !loss, $sformatf(
          "%s: LOCK_STATUS 0x%h, loss %0d expected", what, value, loss));
    check(!runners[ch].running, $sformatf("%s: the model has channel %0d still running", what, ch));
    rd(REG_ACQ_STATUS, value);
    // A negative count stands for a search started by the request
    check(value[0] == (queued < 0) && int'(value[18:16]) == (queued < 0 ? 0 : queued), $sformatf(
          "%s: ACQ_STATUS 0x%h, expected %s",
          what,
          value,
          queued < 0 ? "a search running" : $sformatf(
              "idle with %0d request queued", queued
          )
          ));
    acq_ring_read();
    check(acq_got.size() == 0, $sformatf(
          "%s: %0d acquisition records before any search ended", what, acq_got.size()));
    cmds.running[ch] = 0;
    cmds.queue[ch].delete();
    cmds.newest_valid[ch] = 0;
    run_settle[ch].push_back(now);
  endtask

  // Wait for the interrupt output, with REACQ the only enabled cause that can rise
  task automatic wait_irq(longint unsigned limit_cycles, string what);
    int unsigned seen;
    longint unsigned limit;
    seen  = irq_rise.size();
    limit = cycle + limit_cycles;
    while (irq_rise.size() == seen && cycle < limit) @(posedge clk);
    check(irq_rise.size() > seen, $sformatf("%s: no interrupt within %0d cycles", what, limit_cycles
          ));
  endtask

  // The satellite jumps in code phase and Doppler, as after a blockage, with a continuous carrier
  task automatic satellite_jump(int s, real chips, real hz);
    real t;
    t = (smp_next_due[lsat[s].port] - smp_pause_total) * 1.0e-9;
    lgen[s].carr_freq += hz;
    lgen[s].carr_phase0 -= hz * t;
    lgen[s].code_phase0 += chips - LOOP_AID_RATIO * hz * t;
  endtask

  // Loss of lock ends a tracked BOCs(1,1) channel, and with REACQ_EN set its reacquisition
  // request starts a search at once with the stopping dump's port, code slot, LEN and BOC
  // parameters, the rest from the registers. Its hand-off restarts the channel, which pulls in
  // again. The registers hold decoys while the request is formed, and the channel's shadow until
  // the host restores it during the search, so a field taken from the wrong place shows.
  localparam int CH = 3;

  task automatic case_reacq();
    loop_design_t d;
    grd_tb_cfg_t c;
    grd_tb_cfg_t decoy;
    grd_acq_req regs_req;
    grd_acq_req r;
    grd_acq_result res;
    grd_cmd_words_t words;
    grd_acq_rec got_rec;
    longint unsigned base;
    longint unsigned index_before;
    longint unsigned index_after;
    longint unsigned restart;
    real samples;
    bit [31:0] value;
    bit decoy_code[];
    bit started;
    bit hit;
    int k;
    int first;
    int locked;
    int unsigned cn0_best;

    add_loop_sat(0,
                 '{
                     port: 0,
                     slot: 0,
                     len: 256,
                     boc_ratio: 2,
                     boc_cos: 0,
                     rho: 0.03125,
                     doppler: 1.37 * BIN_HZ,
                     doppler_dot: 0.0,
                     data_epochs: 0
                 },
                 0.6);
    decoy_code = new[512];
    foreach (decoy_code[b]) decoy_code[b] = test_rng.chance(50);
    load_code(7, decoy_code, image);
    samples = 256.0 / 0.03125;
    d = default_design(samples, sample_rate());
    d.pll_bw = 0.1 * sample_rate() / samples;
    // The frequency discriminator is noisy over a quarter of a millisecond, so the hand-over
    // waits for fewer quiet updates against a wider threshold
    d.fll_thr = 5000;
    d.fll_count = 6;
    // Code lock against a signal near 60 dB-Hz on a two-dump average, so that a loss of lock
    // comes some 22 dumps after the satellite has gone
    lock_profile(0, d, samples, lock0_word(1, 2, 60, 90, 4), lock1_word(50, 45, 0, 0));
    c = loop_cfg(CH, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    c.code_ofs[7] = -512;
    c.sc_ofs[7] = -1024;
    c.loop[2] = loop2_word(cn0_offset(samples), 0, 0, 1);
    setup_loop_channel_cfg(CH, 0, c);
    decoy = default_cfg(1, 7, 512);

    acq_model = new(ACQ_FFT_N, NP);
    acq_regs = new(ACQ_FFT_N);
    acq_ring_setup();
    regs_req = acq_regs.request();
    regs_req.port = 1;
    regs_req.code_slot = 7;
    regs_req.len = 512;
    regs_req.boc_ratio = 1;
    regs_req.boc_cos = 1;
    regs_req.spc_log2 = 2;
    regs_req.coh = 1;
    regs_req.noncoh = 2;
    regs_req.dop_min = 0;
    regs_req.dop_bins = 3;
    regs_req.fine_log2 = 2;
    regs_req.start = 0;
    regs_req.tag = test_rng.range(0, 255);
    regs_req.handoff_en = 0;
    regs_req.handoff_ch = 9;
    regs_req.thresh = 16 * 6;
    regs_req.code_rate = 48'(64'd1 << 43);
    regs_req.aid_code = LOOP_AID_CODE;
    regs_req.aid_shift = LOOP_AID_SHIFT;
    acq_write_registers(regs_req);
    wr(REG_IRQ_STATUS, 32'h3FFF);
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_REACQ) | (32'(1) << IRQ_ACQ_DONE));

    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    send(loop_start(CH, base, 100.0, 0.05, 0.0), "START channel 3");
    cmds.running[CH] = 1;
    consume_loop();
    wait_samples(0, 20_000);
    write_shadow(CH, decoy);
    cmds.shadow[CH] = to_shadow(decoy);
    wait_samples(0, 80_000);
    rd(REG_IRQ_STATUS, value);
    check(value == 0 && irq === 1'b0, $sformatf("IRQ_STATUS 0x%h while the signal is tracked", value
          ));

    wr(REG_ACQ_CTRL, 32'h3);
    regs_req.handoff_en = 1;
    index_before = port_index(0);
    satellite_jump(0, 97.3, 0.55 * BIN_HZ);
    note("satellite jumped");
    wait_irq(6_000_000, "loss of lock");
    index_after = port_index(0);
    expect_lock_stop(CH, 1, -1, "loss of lock");
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_REACQ);
    repeat (4) @(posedge clk);
    check(irq === 1'b0, "o_irq still high after IRQ_REACQ was cleared");

    // The host restores the shadow for the hand-off while the search runs
    write_shadow(CH, c);
    cmds.shadow[CH] = to_shadow(c);
    rd(REG_ACQ_STATUS, value);
    check(int'(value[18:16]) == 0 && value[0], $sformatf(
          "ACQ_STATUS 0x%h: the request did not start a search", value));

    wait_irq(4_000_000, "reacquisition search");
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_ACQ_DONE] && !value[IRQ_REACQ], $sformatf("search done: IRQ_STATUS 0x%h", value
          ));
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_ACQ_DONE);
    rd(REG_ACQ_STATUS, value);
    check(int'(value[18:16]) == 0, $sformatf(
          "ACQ_STATUS 0x%h: request still queued after its search", value));
    for (int tries = 0; tries < 40 && acq_got.size() == 0; tries++) begin
      acq_ring_read();
      if (acq_got.size() == 0) repeat (50) @(posedge clk);
    end
    if (acq_got.size() == 0) begin
      fail("no record of the reacquisition search");
      return;
    end
    got_rec = acq_got.pop_front();

    // The request: entry fields, the registers for the rest, START at W + 16 when it was taken
    r = regs_req.copy();
    r.port = 0;
    r.code_slot = 0;
    r.len = 256;
    r.boc_ratio = 2;
    r.boc_cos = 0;
    r.handoff_ch = CH;
    r.reacq = 1;
    r.start = got_rec.start;
    note($sformatf(
         "reacquisition request taken with START %0d; port index %0d before the jump, %0d at the stop",
         got_rec.start,
         index_before,
         index_after
         ));
    check(got_rec.start >= index_before && got_rec.start <= index_after + 16, $sformatf(
          "record START %0d, expected the write index plus 16 between %0d and %0d",
          got_rec.start,
          index_before,
          index_after + 16
          ));
    check(acq_model.check(r, 1, got_rec.start - 16) == ACQ_DONE,
          "testbench: the model refuses the request");
    hit = acq_model.lookup(r);
    acq_expect(r, lgen[0].code, hit, res);
    if (res == null) return;
    acq_check_record(got_rec, r, res, "reacquisition of channel 3", started, words);
    if (!started) begin
      fail("no START accepted from the reacquisition of channel 3");
      return;
    end
    restart = {words[3], words[2]};
    runners[CH].add_cmd(words, to_chan_cfg(cfgs[CH]));
    cmds.running[CH] = 1;

    wait_samples(0, 300_000);
    rd(REG_IRQ_STATUS, value);
    check(!value[IRQ_REACQ], $sformatf("IRQ_STATUS 0x%h: a second reacquisition request", value));
    rd(REG_ACQ_REACQ_DROPS, value);
    check(value == 0, $sformatf("ACQ_REACQ_DROPS %0d", value));
    rd(REG_ACQ_RECORDS, value);
    check(value == 1, $sformatf("ACQ_RECORDS %0d, one search expected", value));
    check_all_records();

    locked = 0;
    cn0_best = 0;
    k = -1;
    first = -1;
    for (int n = 0; n < got[CH].size(); n++) begin
      if (got[CH][n].index < restart) begin
        if (got[CH][n].loop_word0[11]) locked++;
        if (got[CH][n].loop_word0[9:0] > cn0_best) cn0_best = got[CH][n].loop_word0[9:0];
      end else begin
        if (first < 0) first = n;
        if (k < 0 && got[CH][n].loop_word0[12] && !got[CH][n].loop.fll_mode) k = n;
      end
    end
    note($sformatf(
         "channel 3: %0d records with code lock before the jump, C/N0 up to %0.1f dB-Hz",
         locked,
         real'(cn0_best) / 10.0
         ));
    check(locked >= 5, $sformatf("only %0d records with code lock before the jump", locked));
    note($sformatf(
         "channel 3: %0d records before the hand-off, FLL handed over %0d records after it",
         first,
         k - first
         ));
    check(first >= 0 && k > first && k - first <= 30,
          "channel 3: no FLL hand-over after the reacquisition");
    check_lock(CH, 15, 0.05, 0.05, "reacquisition");
    read_lock_status(CH, value);
    check(value[11], $sformatf("LOCK_STATUS 0x%h: no code lock after the reacquisition", value));
  endtask

  initial begin
    watchdog_cycles = 4_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "bitsync";
    if (case_name == "reacq") watchdog_cycles = 14_000_000;
    if (case_name inside {"symsync", "symsync_data", "symsync_long"}) watchdog_cycles = 12_000_000;
    #1;
    loop_init();
    case (case_name)
      "bitsync": case_bitsync();
      "symsync": case_symsync(0);
      "symsync_data": case_symsync(1);
      "symsync_long": case_symsync(0, 1);
      "loss": case_loss();
      "ambiguity": case_ambiguity();
      "reacq": case_reacq();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    finish_test();
  end
endmodule
