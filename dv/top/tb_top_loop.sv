// Closed loops at the top: pull-in and tracking, Doppler through zero, mode switches and commands
// on the epoch's vector, every record checked against the models; +CASE=<name> picks the case
module tb_top_loop;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_loop_top.svh"

  string case_name;

  // Wait until the reference port has written count more samples, draining the ring meanwhile
  task automatic run_for(int count);
    wait_samples(0, count);
  endtask

  // Pull-in from a START with frequency and code offsets, FLL to PLL, then scalar tracking
  task automatic case_track();
    loop_design_t d;
    longint unsigned base;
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
    add_loop_sat(1,
                 '{
                     port: 1,
                     slot: 1,
                     len: 340,
                     boc_ratio: 0,
                     boc_cos: 0,
                     rho: 0.455,
                     doppler: -2600.0,
                     doppler_dot: 0.0,
                     data_epochs: 2
                 },
                 2.5);
    add_loop_sat(2,
                 '{
                     port: 0,
                     slot: 2,
                     len: 256,
                     boc_ratio: 2,
                     boc_cos: 0,
                     rho: 0.1237,
                     doppler: 600.0,
                     doppler_dot: 0.0,
                     data_epochs: 0
                 },
                 2.5);
    add_loop_sat(3,
                 '{
                     port: 1,
                     slot: 3,
                     len: 256,
                     boc_ratio: 2,
                     boc_cos: 1,
                     rho: 0.1237,
                     doppler: -300.0,
                     doppler_dot: 0.0,
                     data_epochs: 0
                 },
                 2.5);

    // BPSK, dot-product DLL at +-0.25 chip
    d = default_design(300.0 / 0.41, sample_rate());
    setup_loop_channel(0, 0, loop_cfg(
                       0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0)),
                       d);
    // BPSK with data, envelope DLL at +-0.375 chip (slope 1 / (1 - 0.375)), second-order DLL,
    // third-order PLL with FLL assist
    d = default_design(340.0 / 0.455, sample_rate());
    d.third_order = 1;
    d.assist = 0.02;
    d.code_slope = 1.6;
    d.dll_int = 0.005;
    setup_loop_channel(1, 1, loop_cfg(
                       1, 1, TRACK_CONV, CTRL_SCALAR, 96, 0, loop_word0(1, 1, 1, 0, 0, 1, 1, 0)),
                       d);
    // BOC(1,1) sine in conventional mode: early and late at +-0.1 chip on a main lobe of slope 3
    d = boc_design(256.0 / 0.1237, sample_rate());
    d.code_slope = 6.0;
    setup_loop_channel(2, 2, loop_cfg(
                       2, 2, TRACK_CONV, CTRL_SCALAR, 26, 0, loop_word0(2, 1, 0, 0, 0, 0, 0, 0)),
                       d);
    // BOC(1,1) cosine in double-estimator mode: code early and late at +-0.25 chip, subcarrier at
    // +-0.25 sub-chip (slope 4 per sub-chip), the subcarrier started 0.2 sub-chip off
    d = boc_design(256.0 / 0.1237, sample_rate());
    d.sc_slope = 4.0;
    setup_loop_channel(3, 3, loop_cfg(
                       3, 3, TRACK_DE, CTRL_SCALAR, 64, 64, loop_word0(3, 1, 0, 0, 0, 0, 0, 0)), d);
    // The first satellite again under blended control, and the second under vector control
    d = default_design(300.0 / 0.41, sample_rate());
    setup_loop_channel(4, 0, loop_cfg(
                       4, 0, TRACK_CONV, CTRL_BLENDED, 64, 0, loop_word0(4, 1, 0, 0, 0, 0, 0, 0)),
                       d);
    d = default_design(340.0 / 0.455, sample_rate());
    setup_loop_channel(5, 1, loop_cfg(
                       5, 1, TRACK_CONV, CTRL_VECTOR, 96, 0, loop_word0(5, 1, 1, 0, 0, 0, 0, 0)),
                       d);

    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    send(loop_start(0, base, 1500.0, 0.2, 0.0), "START channel 0");
    send(loop_start(1, base + 36, -1200.0, -0.15, 0.0), "START channel 1");
    send(loop_start(2, base + 300, 900.0, 0.08, 0.0), "START channel 2");
    send(loop_start(3, base + 444, 700.0, 0.05, 0.2), "START channel 3");
    send(loop_start(4, base + 512, -700.0, -0.1, 0.0), "START channel 4");
    send(loop_start(5, base + 800, 0.0, 0.0, 0.0), "START channel 5");
    for (int ch = 0; ch < 6; ch++) cmds.running[ch] = 1;
    consume_loop();
    run_for(100_000);
    check_all_records();

    for (int ch = 0; ch < 5; ch++) begin
      int k;
      k = handover_record(ch);
      note($sformatf("channel %0d: FLL handed over after record %0d", ch, k));
      check(k > 0 && k <= ((ch == 2 || ch == 3) ? 30 : 60), $sformatf(
            "channel %0d: FLL handed over after record %0d", ch, k));
    end
    check_lock(0, 25, 0.05, 0.05, "BPSK, dot-product DLL");
    check_lock(1, 25, 0.05, 0.05, "BPSK with data, third-order PLL");
    check_lock(2, 10, 0.05, 0.03, "BOC conventional");
    check_lock(3, 10, 0.05, 0.03, "BOC double estimator");
    check_lock(4, 25, 0.05, 0.05, "BPSK blended");
    check_range(3, 10, 0.05);
    check_vector(5);
  endtask

  // Subcarrier phase (sub-chips, modulo the waveform's two sub-chips) against the generated one
  function automatic real sc_error(int ch, grd_dump_rec r);
    return wrap(
        real'(r.sc_count) + real'(r.sc_phase) / TWO_48 -
                real'(lsat[chan_sat[ch]].boc_ratio) * true_code(
            chan_sat[ch], r.index
        ),
        2.0
    );
  endfunction

  // Double estimator: subcarrier on the generated one, and the combined range (code phase plus
  // the range residual over R, in chips) within max_err sub-chip of the true code phase
  task automatic check_range(int ch, int count, real max_err);
    real worst_sc;
    real worst_rho;
    int  n;
    real ratio;
    ratio = real'(lsat[chan_sat[ch]].boc_ratio);
    n = got[ch].size();
    worst_sc = 0.0;
    worst_rho = 0.0;
    for (int k = n - count; k >= 0 && k < n; k++) begin
      real combined;
      real rho_err;
      grd_dump_rec r;
      r = got[ch][k];
      combined = real'(r.code_phase[61:48]) + real'(r.code_phase[47:0]) / TWO_48 +
                 real'(longint'(r.loop.range)) / TWO_48 / ratio;
      rho_err = ratio *
          wrap(true_code(chan_sat[ch], r.index) - combined, real'(lsat[chan_sat[ch]].len));
      if (real_abs(rho_err) > worst_rho) worst_rho = real_abs(rho_err);
      if (real_abs(sc_error(ch, r)) > worst_sc) worst_sc = real_abs(sc_error(ch, r));
    end
    note($sformatf(
         "channel %0d: subcarrier within %0.4f sub-chip, combined range within %0.4f sub-chip over the last %0d records",
         ch,
         worst_sc,
         worst_rho,
         count
         ));
    check(worst_sc < max_err, $sformatf("channel %0d: subcarrier %0.4f sub-chip off", ch, worst_sc
          ));
    check(worst_rho < max_err, $sformatf(
          "channel %0d: combined range %0.4f sub-chip off", ch, worst_rho));
  endtask

  // DLL-to-SLL correction: started a whole sub-chip off, the subcarrier is put onto the code
  // estimate, and in lock the difference stays small and no further correction fires
  task automatic case_de();
    loop_design_t d;
    longint unsigned base;
    int corrections;
    int late_corrections;
    int first;
    int n;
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
    // ALPHA 0.1 takes the difference filter past half a sub-chip in about seven updates
    d = boc_design(256.0 / 0.1237, sample_rate());
    d.sc_slope = 4.0;
    d.alpha = 6554;
    setup_loop_channel(0, 0, loop_cfg(
                       0, 0, TRACK_DE, CTRL_SCALAR, 64, 64, loop_word0(0, 1, 0, 0, 0, 0, 0, 1)), d);
    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    send(loop_start(0, base, 300.0, 0.03, 1.0), "START channel 0");
    cmds.running[0] = 1;
    consume_loop();
    run_for(80_000);
    check_all_records();

    corrections = 0;
    late_corrections = 0;
    first = -1;
    n = got[0].size();
    for (int k = 0; k < got[0].size(); k++)
      if (got[0][k].loop.correction) begin
        corrections++;
        if (first < 0) first = k;
        if (k >= n - 10) late_corrections++;
      end
    note($sformatf(
         "channel 0: %0d corrections, the first after record %0d, %0d in the last 10 records",
         corrections,
         first,
         late_corrections
         ));
    check(first >= 0, "channel 0: no DLL-to-SLL correction after starting a sub-chip off");
    check(late_corrections == 0, $sformatf(
          "channel 0: %0d corrections in lock (last 10 records)", late_corrections));
    for (int k = n - 10; k >= 0 && k < n; k++) begin
      int difference;
      difference = int'(signed'(got[0][k].loop.sc_diff));
      check(
          difference < 1638 && difference > -1638, $sformatf(
          "channel 0 record %0d: DLL-to-SLL difference %0d (2^-14 sub-chip) in lock", k, difference
          ));
    end
    check_lock(0, 10, 0.05, 0.03, "double estimator after the correction");
    check_range(0, 10, 0.05);
  endtask

  // Vector control: discriminators reported, loop terms held at zero (the invariants check the rates)
  task automatic check_vector(int ch);
    int nonzero;
    nonzero = 0;
    for (int k = 0; k < got[ch].size(); k++) begin
      check(got[ch][k].loop.vector, $sformatf("channel %0d record %0d: vector flag clear", ch, k));
      if (got[ch][k].loop.disc_pll != 0) nonzero++;
    end
    check(
        got[ch].size() > 10 && nonzero > got[ch].size() / 2, $sformatf(
        "channel %0d: %0d of %0d records with a carrier discriminator", ch, nonzero, got[ch].size()
        ));
  endtask

  // Doppler through zero with the loops closed
  task automatic case_doppler();
    loop_design_t d;
    longint unsigned base;
    // Zero crossings about 1.6 ms (BPSK) and 2 ms (BOC) into the run, once every loop has settled
    add_loop_sat(0,
                 '{
                     port: 0,
                     slot: 0,
                     len: 300,
                     boc_ratio: 0,
                     boc_cos: 0,
                     rho: 0.41,
                     doppler: 1440.0,
                     doppler_dot: -0.9e6,
                     data_epochs: 0
                 },
                 2.5);
    add_loop_sat(1,
                 '{
                     port: 1,
                     slot: 1,
                     len: 256,
                     boc_ratio: 2,
                     boc_cos: 0,
                     rho: 0.1237,
                     doppler: -700.0,
                     doppler_dot: 0.35e6,
                     data_epochs: 0
                 },
                 2.5);
    // Third-order PLL: no steady-state error on the ramp
    d = default_design(300.0 / 0.41, sample_rate());
    d.third_order = 1;
    setup_loop_channel(0, 0, loop_cfg(
                       0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 1, 0, 0)),
                       d);
    // Second-order PLL with FLL assist: about 0.05 cycle of lag on this ramp (rate / w0^2); the
    // BOC channels see 0.06 cycle on theirs
    d = default_design(300.0 / 0.41, sample_rate());
    d.assist = 0.05;
    d.dll_int = 0.005;
    setup_loop_channel(1, 0, loop_cfg(
                       1, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(1, 1, 0, 0, 0, 0, 1, 0)),
                       d);
    // Double estimator with adaptive spacing from 0.25 chip down to 0.125 chip in steps of 8,
    // BETA 0.1 per update
    d = boc_design(256.0 / 0.1237, sample_rate());
    d.sc_slope = 4.0;
    d.narrow = 32;
    d.step_log2 = 3;
    d.beta = 6554;
    setup_loop_channel(2, 1, loop_cfg(
                       2, 1, TRACK_DE, CTRL_SCALAR, 64, 64, loop_word0(2, 1, 0, 0, 1, 0, 0, 0)), d);
    // Double estimator with four-point envelope discriminators: code slope 1 / (1 - 0.25),
    // subcarrier slope 2 / (1 - 0.5), and a third-order PLL
    d = boc_design(256.0 / 0.1237, sample_rate());
    d.code_slope = 1.333;
    d.sc_slope = 4.0;
    d.third_order = 1;
    setup_loop_channel(3, 1, four_point_cfg(3, 1, loop_word0(3, 1, 1, 1, 0, 1, 0, 0)), d);

    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    send(loop_start(0, base, 400.0, 0.1, 0.0), "START channel 0");
    send(loop_start(1, base + 100, -500.0, -0.1, 0.0), "START channel 1");
    send(loop_start(2, base + 200, 300.0, 0.05, 0.0), "START channel 2");
    send(loop_start(3, base + 300, -300.0, 0.04, 0.0), "START channel 3");
    for (int ch = 0; ch < 4; ch++) cmds.running[ch] = 1;
    consume_loop();
    run_for(100_000);
    check_all_records();

    for (int ch = 0; ch < 4; ch++) begin
      int  first;
      int  positive;
      int  negative;
      real worst;
      first = handover_record(ch);
      check(first > 0 && first <= ((ch < 2) ? 60 : 30), $sformatf(
            "channel %0d: FLL handed over after record %0d", ch, first));
      if (first < 0) continue;
      positive = 0;
      negative = 0;
      worst = 0.0;
      // Lock is kept through the zero crossing once the PLL has settled
      for (int k = first + ((ch < 2) ? 30 : 10); k < got[ch].size(); k++) begin
        real carr_err;
        real code_err;
        real rate_err;
        record_errors(ch, got[ch][k], carr_err, code_err, rate_err);
        if (real_abs(carr_err) > worst) worst = real_abs(carr_err);
        if (got[ch][k].carr_rate[47]) negative++;
        else positive++;
        check(real_abs(code_err) < 0.05, $sformatf(
              "channel %0d record %0d: code error %0.4f chip", ch, k, code_err));
        if (ch >= 2)
          check(real_abs(sc_error(ch, got[ch][k])) < 0.05, $sformatf(
                "channel %0d record %0d: subcarrier error %0.4f sub-chip",
                ch,
                k,
                sc_error(
                    ch, got[ch][k]
                )
                ));
      end
      note($sformatf(
           "channel %0d: %0d records with a positive and %0d with a negative carrier rate in lock, carrier within %0.4f cycle",
           ch,
           positive,
           negative,
           worst
           ));
      check(positive >= 3 && negative >= 3, $sformatf(
            "channel %0d: the Doppler did not pass through zero in lock", ch));
      check(worst < 0.1, $sformatf(
            "channel %0d: carrier phase error %0.4f cycle through zero", ch, worst));
    end
    check(runners[2].dumps.size() > 0, "testbench: no dump on the adaptive-spacing channel");
    begin
      int narrowed;
      narrowed = 0;
      for (int k = 0; k < got[2].size(); k++)
      if (got[2][k].loop.spacing_en && got[2][k].loop.spacing == 32) narrowed++;
      check(narrowed > 5, $sformatf("channel 2: spacing reached NARROW in %0d records", narrowed));
    end
  endtask

  // Four-point layout: taps 1 to 4 at (+-0.25 chip, +-0.25 sub-chip)
  function automatic grd_tb_cfg_t four_point_cfg(int ch, int s, bit [31:0] loop0);
    grd_tb_cfg_t c;
    c = loop_cfg(ch, s, TRACK_DE, CTRL_SCALAR, 64, 64, loop0);
    c.code_ofs[1] = 64;
    c.sc_ofs[1] = 64;
    c.code_ofs[2] = 64;
    c.sc_ofs[2] = -64;
    c.code_ofs[3] = -64;
    c.sc_ofs[3] = 64;
    c.code_ofs[4] = -64;
    c.sc_ofs[4] = -64;
    return c;
  endfunction

  // Commit new configurations at a tic a little ahead
  task automatic commit(int chs[$], grd_tb_cfg_t next[$]);
    longint unsigned now;
    longint unsigned tic_index;
    bit [31:0] arm;
    arm = 0;
    foreach (chs[k]) begin
      write_shadow(chs[k], next[k]);
      arm |= 32'd1 << chs[k];
    end
    read_tb_now(now);
    tic_index = (now + 600) & ~64'd3;
    wr(REG_TIC_NEXT_LO, tic_index[31:0]);
    wr(REG_TIC_NEXT_HI, tic_index[63:32]);
    wr(REG_COMMIT_ARM, arm);
    wr(REG_TB_CTRL, 32'h10);
    foreach (chs[k]) begin
      runners[chs[k]].commit_valid = 1;
      runners[chs[k]].commit_tic = tic_index;
      runners[chs[k]].commit_cfg = to_chan_cfg(next[k]);
      cfgs[chs[k]] = next[k];
    end
    note($sformatf("commit armed for %0d channels at tic %0d", chs.size(), tic_index));
  endtask

  // Model runs up to the current samples, then every commit in flight must have been applied
  task automatic commits_applied(int chs[$]);
    longint unsigned w_end[NP];
    run_models(w_end);
    foreach (chs[k])
      check(!runners[chs[k]].commit_valid, $sformatf(
            "channel %0d: the commit has not switched in the model yet", chs[k]));
  endtask

  // Double estimator to bump-jumping and back in mid-track, and a jump off a side peak
  task automatic case_switch();
    loop_design_t d;
    longint unsigned base;
    grd_tb_cfg_t to_bj;
    grd_tb_cfg_t to_de;
    grd_tb_cfg_t ch1_de;
    int jumps;
    add_loop_sat(0,
                 '{
                     port: 0,
                     slot: 0,
                     len: 256,
                     boc_ratio: 2,
                     boc_cos: 0,
                     rho: 0.1237,
                     doppler: 400.0,
                     doppler_dot: 0.0,
                     data_epochs: 0
                 },
                 2.5);
    // One profile serves both modes: the DLL gain is set for the conventional BOC slope of 6 per
    // chip, so in double-estimator mode (slope 2) the code loop runs three times slower
    d = boc_design(256.0 / 0.1237, sample_rate());
    d.code_slope = 6.0;
    d.sc_slope = 4.0;
    d.bj_thr = 4;
    // Channel 0 in double-estimator mode, channel 1 in bump-jumping mode half a chip off (on a side
    // peak of the BOC(1,1) correlation, where its very early or very late tap sits on the main peak)
    setup_loop_channel(0, 0, loop_cfg(
                       0, 0, TRACK_DE, CTRL_SCALAR, 64, 64, loop_word0(0, 1, 0, 0, 0, 0, 0, 0)), d);
    setup_loop_channel(1, 0, loop_cfg(
                       1, 0, TRACK_BJ, CTRL_SCALAR, 26, 0, loop_word0(1, 1, 0, 0, 0, 0, 0, 0)), d);
    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    send(loop_start(0, base, 500.0, 0.05, 0.0), "START channel 0");
    send(loop_start(1, base + 300, -400.0, 0.5, 0.0), "START channel 1");
    for (int ch = 0; ch < 2; ch++) cmds.running[ch] = 1;
    consume_loop();
    run_for(60_000);

    // Both switch at one tic: 0 to bump-jumping, 1 to double estimator
    to_bj  = loop_cfg(0, 0, TRACK_BJ, CTRL_SCALAR, 26, 0, cfgs[0].loop[0]);
    ch1_de = loop_cfg(1, 0, TRACK_DE, CTRL_SCALAR, 64, 64, cfgs[1].loop[0]);
    commit('{0, 1}, '{to_bj, ch1_de});
    run_for(4000);
    commits_applied('{0, 1});
    run_for(30_000);

    // Channel 0 back to the double estimator
    to_de = loop_cfg(0, 0, TRACK_DE, CTRL_SCALAR, 64, 64, cfgs[0].loop[0]);
    commit('{0}, '{to_de});
    run_for(4000);
    commits_applied('{0});
    run_for(30_000);
    check_all_records();

    jumps = 0;
    for (int k = 0; k < got[1].size(); k++) if (got[1][k].loop.jump) jumps++;
    note($sformatf("channel 1: %0d jumps", jumps));
    check(jumps >= 1, "channel 1: started on a side peak and never jumped");
    check(got[0].size() > 0 && got[0][got[0].size()-1].track == TRACK_DE,
          "channel 0 is not back in double-estimator mode");
    check(got[1].size() > 0 && got[1][got[1].size()-1].track == TRACK_DE,
          "channel 1 did not switch to double-estimator mode");
    begin
      int seen[3];
      foreach (seen[t]) seen[t] = 0;
      for (int k = 0; k < got[0].size(); k++) seen[got[0][k].track]++;
      check(seen[TRACK_DE] > 30 && seen[TRACK_BJ] > 10, $sformatf(
            "channel 0: %0d double-estimator and %0d bump-jumping records",
            seen[TRACK_DE],
            seen[TRACK_BJ]
            ));
    end
    check_lock(0, 10, 0.05, 0.03, "after DE, BJ and DE");
    check_lock(1, 10, 0.05, 0.03, "after a jump and a switch to DE");
    check_range(0, 10, 0.05);
    check_range(1, 10, 0.05);
  endtask

  // Next epoch of a channel from the model state after its last complete block
  function automatic longint unsigned predict_epoch(int ch);
    grd_chan_runner r;
    bit [63:0] pos;
    bit [47:0] rate;
    bit [63:0] need;
    r = runners[ch];
    pos = {2'b00, r.ctx.code_chip, r.ctx.code_phase};
    rate = r.ctx.code_rate_cmd + r.ctx.code_rate_loop;
    if (r.upd_pending) begin
      rate = r.ctx.code_rate_cmd + ((r.cfg.ctrl == CTRL_VECTOR) ? 48'h0 : r.upd_next.code_rate_loop);
      if (r.upd_next.step_en) pos += r.upd_next.code_step;
    end
    need = (64'(cfgs[ch].len) << 48) - pos;
    return 256 * r.next_block + (need + 64'(rate) - 1) / 64'(rate);
  endfunction

  // RATE commands aimed at the vector of a closed-loop channel's next epoch
  task automatic case_cmd();
    loop_design_t d;
    longint unsigned base;
    longint unsigned targets[$];
    int target_ch[$];
    int sent;
    add_loop_sat(0,
                 '{
                     port: 0,
                     slot: 0,
                     len: 300,
                     boc_ratio: 0,
                     boc_cos: 0,
                     rho: 0.41,
                     doppler: 1500.0,
                     doppler_dot: 0.0,
                     data_epochs: 0
                 },
                 2.5);
    d = default_design(300.0 / 0.41, sample_rate());
    setup_loop_channel(0, 0, loop_cfg(
                       0, 0, TRACK_CONV, CTRL_SCALAR, 64, 0, loop_word0(0, 1, 0, 0, 0, 0, 0, 0)),
                       d);
    setup_loop_channel(1, 0, loop_cfg(
                       1, 0, TRACK_CONV, CTRL_BLENDED, 64, 0, loop_word0(1, 1, 0, 0, 0, 0, 0, 0)),
                       d);
    anchor_loop_ports();
    base = (anchor_w[0] + 1000) & ~64'd3;
    send(loop_start(0, base, 600.0, 0.1, 0.0), "START channel 0");
    send(loop_start(1, base + 128, -600.0, -0.1, 0.0), "START channel 1");
    for (int ch = 0; ch < 2; ch++) cmds.running[ch] = 1;
    consume_loop();
    run_for(40_000);

    sent = 0;
    for (int attempt = 0; attempt < 60 && sent < 8; attempt++) begin
      int ch;
      int dumps_before;
      longint unsigned w_end[NP];
      longint unsigned now;
      longint unsigned epoch_at;
      longint unsigned target;
      grd_cmd_words_t words;
      bit [47:0] carr_rate;
      bit [47:0] code_rate;
      real f_cmd;
      ch = sent % 2;
      run_models(w_end);
      dumps_before = runners[ch].dumps.size();
      // Wait for the next dump of the channel to be modelled
      do begin
        wait_samples(0, 32);
        run_models(w_end);
      end while (runners[ch].dumps.size() == dumps_before);
      // Commands whose pass the model has run are off the queue
      while (cmds.queue[ch].size() != 0 && cmds.queue[ch][0] < 256 * runners[ch].next_block)
      cmds.applied(ch, cmds.queue[ch][0]);
      epoch_at = predict_epoch(ch);
      target   = epoch_at & ~64'd3;
      read_tb_now(now);
      if (target < now + 96) continue;
      f_cmd = lgen[0].carr_freq + ((sent % 4 < 2) ? 25.0 : -25.0);
      carr_rate = 48'(longint'(f_cmd * smp_period[0] * 1.0e-9 * TWO_48));
      code_rate = 48'(longint'((lsat[0].rho + LOOP_AID_RATIO * f_cmd * smp_period[0] * 1.0e-9) * TWO_48));
      // Carrier step of 1/64 cycle and a code step of 1/256 chip forward
      words = make_cmd(
          OP_RATE,
          ch,
          target,
          carr_rate,
          code_rate,
          0,
          48'h0400_0000_0000,
          64'h0000_0100_0000_0000,
          0,
          4'b0011
      );
      send(words, $sformatf("RATE on the epoch vector of channel %0d at %0d", ch, target));
      targets.push_back(target);
      target_ch.push_back(ch);
      sent++;
    end
    note($sformatf("%0d RATE commands aimed at the vector of an epoch", sent));
    check(sent >= 6, $sformatf(
          "testbench: only %0d commands could be aimed at an epoch in time", sent));
    run_for(25_000);
    check_all_records();

    // Each command's target vector holds a dump in the model (the epoch met the command)
    foreach (targets[k]) begin
      bit hit;
      hit = 0;
      for (int m = 0; m < runners[target_ch[k]].dumps.size(); m++)
      if (runners[target_ch[k]].dumps[m].index >= targets[k] && runners[target_ch[k]].dumps[m].index < targets[k] + 4)
        hit = 1;
      check(hit, $sformatf(
            "testbench: channel %0d has no dump on the vector of its RATE at %0d",
            target_ch[k],
            targets[k]
            ));
    end
    check_lock(0, 15, 0.05, 0.05, "scalar after RATE steps");
    check_lock(1, 15, 0.05, 0.05, "blended after RATE steps");
  endtask

  initial begin
    watchdog_cycles = 3_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "track";
    #1;
    loop_init();
    case (case_name)
      "track": case_track();
      "doppler": case_doppler();
      "switch": case_switch();
      "cmd": case_cmd();
      "de": case_de();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    finish_test();
  end
endmodule
