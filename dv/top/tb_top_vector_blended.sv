// Scalar, vector and blended control with FLL handover and control-mode commits in mid-track
module tb_top_vector_blended;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "host/grd_host_rings.svh"
  `include "host/grd_host_track.svh"
  `include "host/grd_host_vector.svh"

  localparam bit [31:0] CMD_BASE = 32'h4000_0000;
  localparam bit [31:0] DUMP_BASE = 32'h9000_0000;
  localparam int        CHANNELS = 5;
  localparam longint    MS = 32736;
  localparam longint    RUN_SAMPLES = 26 * MS;
  localparam longint    COMMIT_AT = 8 * MS;
  localparam longint    MARGIN = 1500;
  // Channel roles
  localparam int        CH_HANDOVER = 0;
  localparam int        CH_BLENDED = 1;
  localparam int        CH_TO_BLENDED = 2;
  localparam int        CH_TO_VECTOR = 3;
  localparam int        CH_SCALAR = 4;
  // Loop design at 1 ms: FLL removing 0.4 of the error per update and handing over after five
  // updates within 20 Hz, PLL of 70 Hz noise bandwidth, DLL removing 0.2 of the code error per
  // update on the envelope discriminator (slope 2 per chip at half-chip spacing)
  localparam real       FLL_GAIN = 0.4;
  localparam real       PLL_BW = 70.0;
  localparam real       DLL_GAIN = 0.2;
  localparam int        FLL_THR = 2600;
  localparam int        FLL_COUNT = 5;
  // Bounds after each channel's settling time. A PLL of this bandwidth at 1 ms updates takes
  // some 40 ms to settle from an arbitrary phase, longer than the run, so its phase bound is
  // wide; the rate in use carries the PLL's proportional term, hence the frequency bound.
  localparam real       CODE_BOUND = 0.05;
  localparam real       PHASE_BOUND = 0.12;
  localparam real       FREQ_BOUND = 25.0;
  localparam real       VECTOR_FREQ_BOUND = 15.0;

  ctrl_mode_e ctrl_now[NC];
  ctrl_mode_e ctrl_new[NC];
  int unsigned commits_seen[NC] = '{default: 0};
  longint unsigned handover_index = 0;
  int fll_records = 0;
  int loop_compared = 0;

  function automatic bit [31:0] gain_word(real value);
    int k;
    int m;
    if (value == 0.0) return 0;
    k = -16;
    while (k < 15 && host_abs(value) / (2.0 ** k) >= 32767.0) k++;
    m = int'(value / (2.0 ** k));
    return {11'b0, 5'(k), 16'(m)};
  endfunction

  // Profile 0 from the design above, for 1 ms of samples
  function automatic void profile_words(output bit [31:0] words[LOOP_PROFILE_WORDS]);
    real fs;
    real n;
    real w0;
    fs = samples_per_second(0);
    n = fs * 1.0e-3;
    w0 = PLL_BW / 0.53;
    foreach (words[w]) words[w] = 0;
    words[LP_KP1] = gain_word(1.414 * w0 * 2147483648.0 / fs);
    words[LP_KP2] = gain_word(w0 * w0 * 1.0e-3 * 2147483648.0 / fs);
    words[LP_KF0] = gain_word(FLL_GAIN * 2147483648.0 / n);
    words[LP_KD1] = gain_word(DLL_GAIN * 17179869184.0 / (2.0 * n));
    words[LP_FLL] = {8'h0, 8'(FLL_COUNT), 16'(FLL_THR)};
  endfunction

  // Loop fields of a record against the loop model's results for the same dump
  function automatic void compare_loop(int ch, int k);
    loop_out_t lo;
    grd_host_rec rec;
    if (k >= runners[ch].loops.size()) return;
    lo = runners[ch].loops[k];
    rec = host_recs[ch][k];
    loop_compared++;
    check(rec.r_c == lo.carr_rate_loop && rec.r_k == lo.code_rate_loop && rec.e_p == lo.disc_pll &&
          rec.e_f == lo.disc_fll && rec.d_code == lo.disc_code && rec.loop_flags[LFLAG_FLL] == lo.fll_mode &&
          rec.loop_flags[LFLAG_VECTOR] == lo.vector && rec.fll_count == lo.fll_count,
          $sformatf("channel %0d record %0d loop fields against the loop model: r_c %h/%h r_k %h/%h e_p %0d/%0d e_f %0d/%0d D %0d/%0d FLL %b/%b",
                    ch, k, rec.r_c, lo.carr_rate_loop, rec.r_k, lo.code_rate_loop, $signed(rec.e_p), lo.disc_pll,
                    $signed(rec.e_f), lo.disc_fll, $signed(rec.d_code), lo.disc_code, rec.loop_flags[LFLAG_FLL],
                    lo.fll_mode));
  endfunction

  initial begin
    longint unsigned now_index;
    longint unsigned start_index;
    longint unsigned tic_index;
    longint unsigned w_end[NP];
    grd_host_rec recs[$];
    grd_cmd_counts_t counts;
    bit [31:0] profile[LOOP_PROFILE_WORDS];
    grd_tb_cfg_t next_cfg[CHANNELS];
    bit armed;

    watchdog_cycles = 16_000_000;
    fe = new(NP);
    image = new();
    cmds = new(NC);
    loop_model = new(NC);
    for (int ch = 0; ch < NC; ch++) begin
      runners[ch] = new(ch, image);
      runners[ch].loop = loop_model;
    end
    #1;
    gen.noise_sigma[0] = 4.0;
    gen.noise_sigma[1] = 0.0;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    profile_words(profile);
    write_profile(0, profile);

    vector_setup(CHANNELS, 1.0);
    ctrl_now = '{default: CTRL_BLENDED};
    ctrl_now[CH_TO_BLENDED] = CTRL_VECTOR;
    ctrl_now[CH_SCALAR] = CTRL_SCALAR;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      cfgs[ch] = host_cfg(ch, ctrl_now[ch]);
      // Profile 0, envelope discriminator, carrier aiding of GPS L1 C/A
      cfgs[ch].loop[0] = 32'h10 | ((ch == CH_HANDOVER || ch == CH_SCALAR) ? 32'h8 : 32'h0);
      cfgs[ch].loop[1] = 32'd43577 | (32'd10 << 16);
      write_shadow(ch, cfgs[ch]);
      ctrl_new[ch] = ctrl_now[ch];
    end
    dring_setup(DUMP_BASE, 16);
    cring_setup(CMD_BASE, 13);
    host_anchor();

    read_tb_now(now_index);
    start_index = al(now_index + 2000);
    for (int ch = 0; ch < CHANNELS; ch++) host_send(ch, vector_start(ch, start_index + 4 * longint'(test_rng.range(0, 2000))));
    cring_kick();

    // The commit: vector to blended on one channel, blended to vector on another
    tic_index = al(start_index + COMMIT_AT);
    foreach (next_cfg[ch]) next_cfg[ch] = cfgs[ch];
    next_cfg[CH_TO_BLENDED].ctrl = CTRL_BLENDED;
    next_cfg[CH_TO_VECTOR].ctrl = CTRL_VECTOR;
    ctrl_new[CH_TO_BLENDED] = CTRL_BLENDED;
    ctrl_new[CH_TO_VECTOR] = CTRL_VECTOR;
    armed = 0;

    while (now_index < start_index + RUN_SAMPLES) begin
      wait_samples(0, 1024);
      recs.delete();
      dring_poll(recs);
      read_tb_now(now_index);

      if (!armed && now_index + 8000 > tic_index) begin
        foreach (next_cfg[ch])
          if (ch == CH_TO_BLENDED || ch == CH_TO_VECTOR) begin
            write_shadow(ch, next_cfg[ch]);
            runners[ch].commit_valid = 1;
            runners[ch].commit_tic = tic_index;
            runners[ch].commit_cfg = to_chan_cfg(next_cfg[ch]);
          end
        wr(REG_TIC_NEXT_LO, tic_index[31:0]);
        wr(REG_TIC_NEXT_HI, tic_index[63:32]);
        wr(REG_COMMIT_ARM, (32'd1 << CH_TO_BLENDED) | (32'd1 << CH_TO_VECTOR));
        wr(REG_TB_CTRL, 32'h10);
        armed = 1;
      end

      foreach (recs[k]) begin
        int ch;
        grd_meas_t m;
        bit commit;
        ch = recs[k].ch;
        if (ch >= CHANNELS) begin
          fail($sformatf("record for channel %0d, which the host did not start", ch));
          continue;
        end
        commit = recs[k].flags[DFLAG_COMMIT];
        check(recs[k].ctrl == ctrl_now[ch], $sformatf("channel %0d record at %0d reports control mode %0d, expected %0d",
                                                      ch, recs[k].index, recs[k].ctrl, ctrl_now[ch]));
        check(recs[k].loop_word0[12] == !recs[k].loop_flags[LFLAG_FLL],
              $sformatf("channel %0d record at %0d: frequency lock %b with FLL %b", ch, recs[k].index,
                        recs[k].loop_word0[12], recs[k].loop_flags[LFLAG_FLL]));
        check(recs[k].loop_flags[LFLAG_VECTOR] == (recs[k].ctrl == CTRL_VECTOR),
              $sformatf("channel %0d record at %0d: vector flag %b in control mode %0d", ch, recs[k].index,
                        recs[k].loop_flags[LFLAG_VECTOR], recs[k].ctrl));
        host_recs[ch].push_back(recs[k]);
        m = host_measure(ch, recs[k]);
        if (commit) begin
          commits_seen[ch]++;
          ctrl_now[ch] = ctrl_new[ch];
        end
        host_account(ch, recs[k], ctrl_now[ch] == CTRL_VECTOR);
        vector_measure(ch, m);

        // FLL pull-in, then the PLL for good
        if (ch == CH_HANDOVER) begin
          if (recs[k].loop_flags[LFLAG_FLL]) begin
            fll_records++;
            check(handover_index == 0, $sformatf("FLL again at %0d after the handover at %0d", recs[k].index,
                                                 handover_index));
          end else if (handover_index == 0) begin
            handover_index = recs[k].index;
          end
        end else begin
          check(!recs[k].loop_flags[LFLAG_FLL] || ch == CH_SCALAR,
                $sformatf("channel %0d in FLL mode without FLL_PULLIN", ch));
        end
      end

      // Vector channels get rates and code steps, blended channels rates only, scalar ones nothing
      if (vector_round(now_index)) begin
        for (int ch = 0; ch < CHANNELS; ch++)
          if (ctrl_now[ch] != CTRL_SCALAR) vector_command(ch, now_index, MARGIN, ctrl_now[ch] == CTRL_VECTOR);
        cring_kick();
      end
    end
    cring_wait(cring_wptr, 20_000, "last commands");

    read_cmd_counts(counts);
    for (int r = 1; r <= 6; r++) check(counts.rej[r] == 0, $sformatf("%0d commands rejected with reason %0d", counts.rej[r], r));
    check(counts.accepted == host_cmds, $sformatf("ACCEPT_COUNT %0d for %0d commands", counts.accepted, host_cmds));
    rd_expect(ring_reg(RING_DUMP, REG_RING_DROPS), 0, "dump ring drops");

    // Handover and commits as configured
    note($sformatf("FLL on channel %0d for %0d records, PLL from %0d", CH_HANDOVER, fll_records, handover_index));
    check(fll_records >= FLL_COUNT - 1 && handover_index != 0, "no FLL-to-PLL handover");
    check(commits_seen[CH_TO_BLENDED] == 1 && commits_seen[CH_TO_VECTOR] == 1,
          $sformatf("commit records %0d and %0d", commits_seen[CH_TO_BLENDED], commits_seen[CH_TO_VECTOR]));

    // Tracking against the truth
    for (int ch = 0; ch < CHANNELS; ch++) host_print_errors(ch);
    host_bounds(CH_HANDOVER, (handover_index + 8 * MS > start_index + 16 * MS) ? handover_index + 8 * MS :
                start_index + 16 * MS, CODE_BOUND, PHASE_BOUND, FREQ_BOUND, "blended after the handover");
    host_bounds(CH_BLENDED, start_index + 16 * MS, CODE_BOUND, PHASE_BOUND, FREQ_BOUND, "blended");
    host_bounds(CH_SCALAR, start_index + 16 * MS, CODE_BOUND, PHASE_BOUND, FREQ_BOUND, "scalar");
    host_bounds(CH_TO_BLENDED, tic_index + 12 * MS, CODE_BOUND, PHASE_BOUND, FREQ_BOUND, "vector to blended");
    host_bounds(CH_TO_VECTOR, tic_index + 4 * MS, CODE_BOUND, 0.5, VECTOR_FREQ_BOUND, "blended to vector");

    // Every record against the channel model with the loop model closing the loops
    run_models(w_end);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      host_compare_model(ch, 256 * ((w_end[0] >> 8) - 4));
      for (int k = 0; k < host_recs[ch].size(); k++) compare_loop(ch, k);
    end
    note($sformatf("%0d records, %0d commands, %0d filter rounds, %0d records' loop fields compared", host_records,
                   host_cmds, rounds, loop_compared));
    finish_test();
  end
endmodule
