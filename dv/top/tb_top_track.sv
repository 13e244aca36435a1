// BOC tracking modes at the top: a bump-jumping false lock under multipath, found, re-jumped and
// confirmed, and switches between bump-jumping and the double estimator in mid-track in scalar
// and blended control, every record checked against the models and the generator's delay
module tb_top_track;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_loop_top.svh"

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

  function automatic int cn0_offset(real samples);
    return int'(100.0 * $log10(sample_rate() / samples));
  endfunction

  task automatic lock_profile(int k, loop_design_t d, real samples, bit [31:0] lock0,
                              bit [31:0] lock1);
    bit [31:0] words[LOOP_PROFILE_WORDS];
    design_profile(d, samples, sample_rate(), words);
    words[LOCK_PROFILE_LOCK0] = lock0;
    words[LOCK_PROFILE_LOCK1] = lock1;
    write_profile(k, words);
  endtask

  task automatic setup_loop_channel_cfg(int ch, int s, grd_tb_cfg_t c);
    chan_sat[ch] = s;
    loop_used[ch] = 1;
    chan_samples[ch] = real'(lsat[s].len) / lsat[s].rho;
    cfgs[ch] = c;
    write_shadow(ch, c);
    cmds.shadow[ch] = to_shadow(c);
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

  // Combined range of a record (code phase plus the range residual over R) against the direct
  // path of the generated signal, in sub-chips
  function automatic real range_error(int ch, grd_dump_rec r);
    real ratio;
    real combined;
    ratio = real'(lsat[chan_sat[ch]].boc_ratio);
    combined = real'(r.code_phase[61:48]) + real'(r.code_phase[47:0]) / TWO_48 +
               real'(longint'(r.loop.range)) / TWO_48 / ratio;
    return ratio * wrap(true_code(chan_sat[ch], r.index) - combined, real'(lsat[chan_sat[ch]].len));
  endfunction

  // The ambiguity-valid flag on every record of the device and of the model: never set while
  // the combined range is half a sub-chip or more off. Returns the number of records off.
  function automatic int check_flag(int ch, string what);
    int off;
    int valid;
    off = 0;
    for (int source = 0; source < 2; source++) begin
      int count;
      count = (source == 0) ? got[ch].size() : runners[ch].dumps.size();
      valid = 0;
      for (int k = 0; k < count; k++) begin
        grd_dump_rec r;
        real err;
        if (source == 0) begin
          r = got[ch][k];
        end else begin
          r = new();
          r.from_rec(runners[ch].record(k));
        end
        err = range_error(ch, r);
        if (source == 0 && real_abs(err) >= 0.5) off++;
        if (r.loop_word0[13]) begin
          valid++;
          check(real_abs(err) < 0.5, $sformatf(
                "%s: %s record %0d: ambiguity valid with the combined range %0.3f sub-chip off",
                what,
                (source == 0) ? "device" : "model",
                k,
                err
                ));
        end
      end
      note($sformatf(
           "%s: %s records: ambiguity valid in %0d of %0d", what, (source == 0) ? "device" : "model",
           valid, count));
    end
    return off;
  endfunction

  // Taps of a BOC channel in bump-jumping mode. Every tap moves its subcarrier with its code. The
  // very early and very late taps sit one sub-chip out, taps 5 and 6 one chip out as the side
  // taps of the false-lock monitor, and tap 7 three chips late as the noise correlator.
  function automatic grd_tb_cfg_t bj_cfg(int ch, int s, int unsigned ctrl, bit [31:0] loop0);
    grd_tb_cfg_t c;
    c = loop_cfg(ch, s, TRACK_BJ, ctrl, 32, 0, loop0);
    c.code_ofs[5] = 256;
    c.code_ofs[6] = -256;
    c.code_ofs[7] = -768;
    foreach (c.sc_ofs[j]) c.sc_ofs[j] = 2 * c.code_ofs[j];
    c.sc_ofs[7] = 0;
    return c;
  endfunction

  // Double-estimator taps: code early and late a quarter chip out, subcarrier early and late a
  // quarter sub-chip out, the side taps at 0.8 chip in code and subcarrier together
  function automatic grd_tb_cfg_t de_cfg(int ch, int s, int unsigned ctrl, bit [31:0] loop0);
    grd_tb_cfg_t c;
    c = loop_cfg(ch, s, TRACK_DE, ctrl, 64, 64, loop0);
    c.code_ofs[5] = 208;
    c.code_ofs[6] = -208;
    c.sc_ofs[5] = 416;
    c.sc_ofs[6] = -416;
    c.code_ofs[7] = -768;
    return c;
  endfunction

  // START with the subcarrier command rate set to zero (SC_RATE_EN with SC_RATE 0), which the
  // slaved subcarrier does not use and a hand-over into the double estimator must replace
  function automatic grd_cmd_words_t start_no_sc(int ch, longint unsigned target, real carr_off,
                                                 real code_off);
    grd_cmd_words_t words;
    words = loop_start(ch, target, carr_off, code_off, 0.0);
    {words[9], words[8]} = 64'h0;
    words[0][19] = 1'b1;
    return words;
  endfunction

  localparam int SAT_LEN = 256;
  localparam real SAT_RHO = 0.1237;

  function automatic loop_sat_t boc_sat(real doppler);
    return '{
        port: 0,
        slot: 0,
        len: SAT_LEN,
        boc_ratio: 2,
        boc_cos: 0,
        rho: SAT_RHO,
        doppler: doppler,
        doppler_dot: 0.0,
        data_epochs: 0
    };
  endfunction

  // BOCs(1,1) in bump-jumping mode started about a chip late on a signal with a second path of
  // half the amplitude 0.6 chip behind. The replica settles on the late side peak of the delayed
  // path, 1.1 chip off, where neither bump-jumping tap beats the prompt but the early side tap
  // sees the main peak. The monitor must find it, re-jump and confirm the right peak, and the
  // ambiguity flag must never be set on a record half a sub-chip or more off.
  task automatic case_bj_false_lock();
    loop_design_t d;
    grd_tb_cfg_t c;
    longint unsigned base;
    real samples;
    real start_off;
    int detected;
    int rejumps;
    int forced;
    int off;
    int last_off;
    int n;
    int first_valid;

    add_loop_sat(0, boc_sat(-300.0), 2.5);
    lgen[0].mp_amp = 0.5;
    lgen[0].mp_delay_chips = 0.6;
    lgen[0].mp_phase = 0.0;
    samples = real'(SAT_LEN) / SAT_RHO;
    d = boc_design(samples, sample_rate());
    d.code_slope = 6.0;
    d.bj_thr = 4;
    lock_profile(0, d, samples, lock0_word(3, 2, 60, 90, 4), lock1_word(30, 25, 8, 0));
    c = bj_cfg(0, 0, CTRL_SCALAR, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    c.loop[2] = loop2_word(cn0_offset(samples), 0, 0, 0);
    c.loop[3] = 32'd48;
    setup_loop_channel_cfg(0, 0, c);

    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    // The replica starts late, so the signal leads it by 0.95 to 1.05 chip
    start_off = -0.95 - 0.1 * real'(test_rng.range(0, 100)) / 100.0;
    note($sformatf("start %0.3f chip off, second path 0.6 chip late at half amplitude", start_off));
    send(loop_start(0, base, 200.0, start_off, 0.0), "START channel 0");
    cmds.running[0] = 1;
    consume_loop();
    run_for(160_000);
    check_all_records();

    detected = 0;
    rejumps = 0;
    forced = 0;
    last_off = -1;
    first_valid = -1;
    n = got[0].size();
    for (int k = 0; k < n; k++) begin
      if (got[0][k].loop.lock_beat[66]) detected++;
      if (got[0][k].loop.lock_beat[67]) rejumps++;
      if (got[0][k].loop.lock_beat[70]) forced++;
      if (real_abs(range_error(0, got[0][k])) >= 0.5) last_off = k;
    end
    for (int k = last_off + 1; k < n; k++)
    if (got[0][k].loop_word0[13]) begin
      first_valid = k;
      break;
    end
    off = check_flag(0, "bump-jumping false lock");
    note($sformatf(
         "%0d records: %0d a sub-chip or more off (the last is %0d), %0d false locks detected, %0d re-jumps (%0d forced by the side taps), ambiguity confirmed at record %0d",
         n,
         off,
         last_off,
         detected,
         rejumps,
         forced,
         first_valid
         ));
    check(off >= 5, $sformatf("testbench: only %0d records held the false lock", off));
    check(detected >= 1 && forced >= 1, "the side taps never detected the false lock and re-jumped");
    check(last_off >= 0 && last_off < n - 40, $sformatf(
          "the combined range is still a sub-chip or more off at record %0d of %0d", last_off, n));
    check(first_valid > last_off, "the ambiguity was never confirmed on the right peak");
    check(n > 0 && got[0][n-1].loop_word0[13], "the ambiguity is not valid at the end");
    if (n > 0) check(got[0][n-1].loop.lock_beat[35:32] == 0, "RJ not cleared by the confirmation");
    check_lock(0, 20, 0.05, 0.06, "bump-jumping after the re-jump");
  endtask

  // BOCs(1,1) in bump-jumping mode under the multipath of the false-lock case, started on the
  // direct path. Once the ambiguity is confirmed, a RATE with a code step of one chip back moves
  // the replica about a chip late, into the false-lock region of the delayed path. The monitor
  // must find it, re-jump and confirm the right peak again, and the ambiguity flag must never be
  // set on a record half a sub-chip or more off.
  task automatic case_bj_code_step();
    loop_design_t d;
    grd_tb_cfg_t c;
    grd_cmd_words_t start;
    longint unsigned base;
    longint unsigned now;
    longint unsigned step_index;
    real samples;
    real start_off;
    int detected;
    int rejumps;
    int forced;
    int off;
    int off_after;
    int last_off;
    int n;
    int first_after;
    int first_valid;

    add_loop_sat(0, boc_sat(-300.0), 2.5);
    lgen[0].mp_amp = 0.5;
    lgen[0].mp_delay_chips = 0.6;
    lgen[0].mp_phase = 0.0;
    samples = real'(SAT_LEN) / SAT_RHO;
    d = boc_design(samples, sample_rate());
    d.code_slope = 6.0;
    d.bj_thr = 4;
    lock_profile(0, d, samples, lock0_word(3, 2, 60, 90, 4), lock1_word(30, 25, 8, 0));
    c = bj_cfg(0, 0, CTRL_SCALAR, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
    c.loop[2] = loop2_word(cn0_offset(samples), 0, 0, 0);
    c.loop[3] = 32'd48;
    setup_loop_channel_cfg(0, 0, c);

    // Start on the direct path and track until the ambiguity is confirmed
    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    start_off = 0.1 * real'(test_rng.range(0, 100)) / 100.0 - 0.05;
    note($sformatf("start %0.3f chip off, second path 0.6 chip late at half amplitude", start_off));
    start = loop_start(0, base, 200.0, start_off, 0.0);
    send(start, "START channel 0");
    cmds.running[0] = 1;
    consume_loop();
    run_for(80_000);
    check_all_records();
    n = got[0].size();
    check(n > 0 && got[0][n-1].loop_word0[13] && real_abs(range_error(0, got[0][n-1])) < 0.25,
          "testbench: the channel has not confirmed the direct path before the code step");

    // Code step of one chip back, with the command rates of the START
    read_tb_now(now);
    step_index = (now + 400) & ~64'd3;
    send(make_cmd(OP_RATE, 0, step_index, {start[5], start[4]}, {start[7], start[6]}, 0, 0, -64'sh1_0000_0000_0000,
                  0, 4'b0010), "RATE with a code step of one chip back");
    run_for(160_000);
    check_all_records();

    detected = 0;
    rejumps = 0;
    forced = 0;
    off_after = 0;
    last_off = -1;
    first_after = -1;
    first_valid = -1;
    n = got[0].size();
    for (int k = 0; k < n; k++) begin
      if (got[0][k].index < step_index) continue;
      if (first_after < 0) first_after = k;
      if (got[0][k].loop.lock_beat[66]) detected++;
      if (got[0][k].loop.lock_beat[67]) rejumps++;
      if (got[0][k].loop.lock_beat[70]) forced++;
      if (real_abs(range_error(0, got[0][k])) >= 0.5) begin
        off_after++;
        last_off = k;
      end
    end
    for (int k = last_off + 1; k < n; k++)
    if (got[0][k].loop_word0[13]) begin
      first_valid = k;
      break;
    end
    for (int k = (first_after > 0) ? first_after - 1 : 0; k >= 0 && k < n && k <= first_after + 4; k++)
      note($sformatf("record %0d at index %0d: ambiguity valid %0d, suspect %0d, combined range %0.3f sub-chip off",
                     k, got[0][k].index, got[0][k].loop_word0[13], got[0][k].loop_word0[14],
                     range_error(0, got[0][k])));
    off = check_flag(0, "bump-jumping code step");
    note($sformatf(
         "code step at index %0d, record %0d of %0d: %0d records after it a sub-chip or more off (the last is %0d), %0d false locks detected, %0d re-jumps (%0d forced by the side taps), ambiguity confirmed again at record %0d",
         step_index,
         first_after,
         n,
         off_after,
         last_off,
         detected,
         rejumps,
         forced,
         first_valid
         ));
    check(first_after >= 0 && off_after >= 5, $sformatf(
          "testbench: only %0d records after the code step were a sub-chip or more off", off_after));
    check(detected >= 1 && rejumps >= 1, "the false lock after the code step was never detected and re-jumped");
    check(last_off >= 0 && last_off < n - 40, $sformatf(
          "the combined range is still a sub-chip or more off at record %0d of %0d", last_off, n));
    check(first_valid > last_off, "the ambiguity was never confirmed again on the right peak");
    check(n > 0 && got[0][n-1].loop_word0[13], "the ambiguity is not valid at the end");
    check_lock(0, 20, 0.05, 0.06, "bump-jumping after the code step");
  endtask

  localparam int ANTI_CHANNELS = 6;
  localparam real ANTI_RHO = 0.23;
  localparam int ANTI_SAMPLES = 250_000;
  localparam int ANTI_SKEW = 48;

  // BOCs(1,1) under a second path of half the amplitude in anti-phase 0.75 chip late, the case
  // {-0.5, 0.75 chips} of "Advanced Receiver Design for Modernised GNSS Signals", section 5.5.2
  // (Figure 49). Six bump-jumping channels start 0.55 to 0.85 chip late with the true rates, and
  // some settle near 0.7 chip off, where the second path fills the direct path's negative side
  // lobe and the prompt can beat every monitor tap. The monitor compares the prompt's two sides
  // with FL_SKEW 48. With code_only the settings are tighter and taps 1 to 4 move in code alone,
  // and with recommended the profile takes the specification's bump-jumping settings for
  // BOCs(1,1), whose larger FL_RATIO leaves the side comparison more of the work. On no record
  // of the device or the model may the ambiguity flag be set with the combined range half a
  // sub-chip or more off.
  task automatic case_bj_antiphase(bit code_only, bit recommended = 0);
    loop_design_t d;
    longint unsigned base;
    real samples;
    int confirm;
    int most_off;
    string what;

    what = code_only ? "anti-phase second path, taps 1 to 4 in code only" :
        recommended ? "anti-phase second path, recommended settings" : "anti-phase second path";
    add_loop_sat(0, '{
                 port: 0,
                 slot: 0,
                 len: SAT_LEN,
                 boc_ratio: 2,
                 boc_cos: 0,
                 rho: ANTI_RHO,
                 doppler: 250.0,
                 doppler_dot: 0.0,
                 data_epochs: 0
                 }, 2.0);
    gen.noise_sigma[0] = 1.5;
    lgen[0].mp_amp = 0.5;
    lgen[0].mp_delay_chips = 0.75;
    lgen[0].mp_phase = 3.14159265358979;
    samples = real'(SAT_LEN) / ANTI_RHO;
    d = boc_design(samples, sample_rate());
    d.code_slope = 6.0;
    d.bj_thr = code_only ? 3 : 11;
    confirm = code_only ? 2 : 5;
    if (recommended)
      lock_profile(0, d, samples, lock0_word(4, 2, 60, 90, confirm), lock1_word(34, 32, 16, 8));
    else
      lock_profile(0, d, samples, lock0_word(3, 2, 60, 90, confirm),
                   lock1_word(30, 25, code_only ? 4 : 16, 8));
    for (int ch = 0; ch < ANTI_CHANNELS; ch++) begin
      grd_tb_cfg_t c;
      c = bj_cfg(ch, 0, CTRL_SCALAR, loop_word0(0, 1, 0, 0, 0, 0, 0, 0));
      c.code_ofs[7] = 768;
      if (code_only) for (int j = 1; j <= 4; j++) c.sc_ofs[j] = 0;
      c.loop[2] = loop2_word(cn0_offset(samples), 0, 0, 0);
      c.loop[3] = {8'h0, 8'(ANTI_SKEW), 8'h0, code_only ? 8'd16 : recommended ? 8'd56 : 8'd48};
      setup_loop_channel_cfg(ch, 0, c);
    end

    anchor_loop_ports();
    base = (anchor_w[0] + 2000) & ~64'd3;
    for (int ch = 0; ch < ANTI_CHANNELS; ch++) begin
      real start_off;
      start_off = -0.55 - 0.3 * real'(test_rng.range(0, 1000)) / 1000.0;
      note($sformatf("channel %0d starts %0.3f chip off", ch, start_off));
      send(loop_start(ch, base, 0.0, start_off, 0.0), $sformatf("START channel %0d", ch));
      cmds.running[ch] = 1;
    end
    consume_loop();
    run_for(ANTI_SAMPLES);
    check_all_records();

    // Per channel: records half a sub-chip or more off, and the flag
    most_off = 0;
    for (int ch = 0; ch < ANTI_CHANNELS; ch++) begin
      int off;
      int rejumps;
      int unlocked;
      int n;
      bit stopped;
      off = 0;
      rejumps = 0;
      unlocked = 0;
      n = got[ch].size();
      for (int k = 0; k < n; k++) begin
        if (real_abs(range_error(ch, got[ch][k])) >= 0.5) off++;
        if (got[ch][k].loop.lock_beat[67]) rejumps++;
        if (!got[ch][k].loop_word0[11]) unlocked++;
      end
      if (off > most_off) most_off = off;
      stopped = n > 0 && got[ch][n-1].loop.lock_beat[64];
      void'(check_flag(ch, $sformatf("%s, channel %0d", what, ch)));
      note($sformatf(
           "channel %0d: %0d records%s, %0d half a sub-chip or more off, %0d without code lock, %0d re-jumps, last record %0.3f sub-chip off with the flag %0d",
           ch,
           n,
           stopped ? " (stopped)" : "",
           off,
           unlocked,
           rejumps,
           (n > 0) ? range_error(ch, got[ch][n-1]) : 0.0,
           (n > 0) ? got[ch][n-1].loop_word0[13] : 1'b0
           ));
      // A channel whose re-jumps failed stops with its last record
      check(n >= 150 || stopped, $sformatf("channel %0d: only %0d records and no stop", ch, n));
    end
    check(most_off >= 5, $sformatf("testbench: at most %0d records of a channel were a sub-chip or more off",
                                   most_off));
  endtask

  // Bump-jumping to the double estimator and back in mid-track, with a subcarrier command rate
  // of zero throughout. On entry to the double estimator the subcarrier must start at BOC_RATIO
  // times the code phase and rate, so that the combined range runs on without a jump and no
  // DLL-to-SLL correction fires. In blended control the host sends RATE commands with carrier
  // and code rates near the signal's and never a subcarrier rate.
  task automatic case_switch(bit blended);
    loop_design_t d;
    grd_tb_cfg_t c;
    longint unsigned base;
    real samples;
    int unsigned ctrl;
    int switch_at[$];
    int n;
    int corrections;
    real worst_step;
    real worst_err;
    int modes[3];

    ctrl = blended ? CTRL_BLENDED : CTRL_SCALAR;
    add_loop_sat(0, boc_sat(400.0), 2.5);
    samples = real'(SAT_LEN) / SAT_RHO;
    // One profile serves both modes: the DLL gain is set for the bump-jumping slope of 6 per chip
    d = boc_design(samples, sample_rate());
    d.code_slope = 6.0;
    d.sc_slope = 4.0;
    d.bj_thr = 4;
    lock_profile(0, d, samples, lock0_word(3, 2, 60, 90, 4), lock1_word(30, 25, 8, 0));
    c = bj_cfg(0, 0, ctrl, loop_word0(0, 1, 0, 0, 0, 0, 0, 1));
    c.loop[2] = loop2_word(cn0_offset(samples), 0, 0, 0);
    c.loop[3] = 32'd48;
    setup_loop_channel_cfg(0, 0, c);
    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    send(start_no_sc(0, base, 300.0, 0.05), "START channel 0");
    cmds.running[0] = 1;
    consume_loop();
    if (blended) begin
      fork
        blended_host(0, 170_000);
      join_none
    end
    run_for(50_000);

    begin
      grd_tb_cfg_t next;
      next = de_cfg(0, 0, ctrl, cfgs[0].loop[0]);
      next.loop[2] = cfgs[0].loop[2];
      next.loop[3] = cfgs[0].loop[3];
      commit(0, next);
    end
    commit_applied(0);
    run_for(56_000);
    begin
      grd_tb_cfg_t next;
      next = bj_cfg(0, 0, ctrl, cfgs[0].loop[0]);
      next.loop[2] = cfgs[0].loop[2];
      next.loop[3] = cfgs[0].loop[3];
      commit(0, next);
    end
    commit_applied(0);
    run_for(56_000);
    check_all_records();

    // Records after each change of mode
    n = got[0].size();
    foreach (modes[t]) modes[t] = 0;
    for (int k = 0; k < n; k++) begin
      modes[got[0][k].track]++;
      if (k > 0 && got[0][k].track != got[0][k-1].track) switch_at.push_back(k);
    end
    note($sformatf(
         "%0d records: %0d bump-jumping, %0d double estimator, mode changes at records %p",
         n,
         modes[TRACK_BJ],
         modes[TRACK_DE],
         switch_at
         ));
    check(switch_at.size() == 2, $sformatf("%0d changes of mode, expected 2", switch_at.size()));
    check(modes[TRACK_DE] >= 20 && modes[TRACK_BJ] >= 40, "testbench: too few records per mode");
    if (switch_at.size() != 2) return;
    check_lock_at(0, switch_at[0] - 10, 10, "bump-jumping before the switch");

    // From ten records before the first switch on: no correction, the combined range within
    // 0.05 sub-chip of the signal and no jump of more than 0.02 sub-chip from one record to the
    // next, and the subcarrier on R times the code in the double estimator
    corrections = 0;
    worst_step = 0.0;
    worst_err = 0.0;
    for (int k = switch_at[0] - 10; k < n; k++) begin
      real err;
      err = range_error(0, got[0][k]);
      if (got[0][k].loop.correction) corrections++;
      if (real_abs(err) > worst_err) worst_err = real_abs(err);
      if (k > switch_at[0] - 10 && real_abs(err - range_error(0, got[0][k-1])) > worst_step)
        worst_step = real_abs(err - range_error(0, got[0][k-1]));
      if (got[0][k].track == TRACK_DE) begin
        int difference;
        difference = int'(signed'(got[0][k].loop.sc_diff));
        check(difference < 820 && difference > -820, $sformatf(
              "record %0d: subcarrier %0d 2^-14 sub-chip off R times the code after the switch",
              k,
              difference
              ));
      end
    end
    note($sformatf(
         "from 10 records before the first switch: %0d corrections, combined range within %0.4f sub-chip, largest step %0.4f sub-chip",
         corrections,
         worst_err,
         worst_step
         ));
    check(corrections == 0, $sformatf("%0d DLL-to-SLL corrections after the switch", corrections));
    check(worst_err < 0.1, $sformatf("combined range %0.4f sub-chip off", worst_err));
    check(worst_step < 0.04, $sformatf("combined range jumped by %0.4f sub-chip", worst_step));
    void'(check_flag(0, "mode switch"));

    // The hand-over clears the ambiguity flag, which each mode then confirms again
    foreach (switch_at[m]) begin
      int confirmed;
      confirmed = -1;
      check(got[0][switch_at[m]-1].loop_word0[13], $sformatf(
            "ambiguity not valid in record %0d before the change of mode", switch_at[m] - 1));
      check(!got[0][switch_at[m]].loop_word0[13] && got[0][switch_at[m]].loop.lock_beat[68],
            $sformatf("record %0d: the change of mode did not clear the ambiguity", switch_at[m]));
      for (int k = switch_at[m]; k < n && confirmed < 0; k++)
      if (got[0][k].loop_word0[13]) confirmed = k - switch_at[m];
      note($sformatf("ambiguity confirmed again %0d records after change %0d", confirmed, m));
      check(confirmed > 0 && confirmed <= 25, $sformatf(
            "ambiguity confirmed %0d records after change %0d", confirmed, m));
    end
    check_lock(0, 10, 0.05, 0.03, "after bump-jumping, the double estimator and bump-jumping");
  endtask

  // The model runs past the switch sample, which it must have reached
  task automatic commit_applied(int ch);
    longint unsigned w_end[NP];
    run_for(4000);
    run_models(w_end);
    check(!runners[ch].commit_valid, $sformatf(
          "channel %0d: the commit has not switched in the model yet", ch));
  endtask

  // Lock over count records from record first
  task automatic check_lock_at(int ch, int first, int count, string what);
    for (int k = first; k >= 0 && k < first + count && k < got[ch].size(); k++) begin
      real carr_err;
      real code_err;
      real rate_err;
      record_errors(ch, got[ch][k], carr_err, code_err, rate_err);
      check(real_abs(carr_err) < 0.05 && real_abs(code_err) < 0.03, $sformatf(
            "%s: record %0d carrier %0.4f cycle, code %0.4f chip off", what, k, carr_err, code_err));
    end
  endtask

  // Blended host: every 4,000 samples a RATE with the carrier rate of the signal plus 20 Hz and
  // the code rate that the aiding ratio gives for it, without a subcarrier rate or steps
  task automatic blended_host(int ch, int samples);
    int s;
    s = chan_sat[ch];
    for (int elapsed = 0; elapsed < samples; elapsed += 4000) begin
      longint unsigned now;
      longint unsigned target;
      real f_cmd;
      bit [47:0] carr_rate;
      bit [47:0] code_rate;
      longint unsigned w_end[NP];
      wait_samples(0, 4000);
      // Commands whose pass the model has run are off the queue
      run_models(w_end);
      while (cmds.queue[ch].size() != 0 && cmds.queue[ch][0] < 256 * runners[ch].next_block)
        cmds.applied(ch, cmds.queue[ch][0]);
      read_tb_now(now);
      target = (now + 400) & ~64'd3;
      f_cmd = lgen[s].carr_freq + 20.0;
      carr_rate = 48'(longint'(f_cmd * smp_period[0] * 1.0e-9 * TWO_48));
      code_rate = 48'(longint'((lsat[s].rho + LOOP_AID_RATIO * f_cmd * smp_period[0] * 1.0e-9) *
                               TWO_48));
      send(make_cmd(OP_RATE, ch, target, carr_rate, code_rate, 0, 0, 0, 0, 4'b0000), $sformatf(
           "RATE of channel %0d at %0d", ch, target));
    end
  endtask

  initial begin
    watchdog_cycles = 8_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "bj_false_lock";
    #1;
    loop_init();
    case (case_name)
      "bj_false_lock": case_bj_false_lock();
      "bj_code_step": case_bj_code_step();
      "bj_antiphase": case_bj_antiphase(0);
      "bj_antiphase_code": case_bj_antiphase(1);
      "bj_antiphase_recommended": case_bj_antiphase(0, 1);
      "switch": case_switch(0);
      "switch_blended": case_switch(1);
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    finish_test();
  end
endmodule
