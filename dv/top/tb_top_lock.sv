// Lock supervisor at the top: bit synchronization and an aligned long integration, loss of lock
// with its reacquisition request, and the ambiguity flag through a sub-chip false lock
module tb_top_lock;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "grd_loop_top.svh"

  localparam bit [15:0] REG_LOCK_STATUS = 16'h0C00;
  localparam int IRQ_REACQ = 5;

  string case_name;

  task automatic run_for(int count);
    wait_samples(0, count);
  endtask

  function automatic bit [31:0] lock0_word(int cn0_log2, int pl_log2, int pl_on, int pl_off, int confirm);
    return {8'(confirm), 8'(pl_off), 8'(pl_on), 4'(pl_log2), 4'(cn0_log2)};
  endfunction

  function automatic bit [31:0] lock1_word(int cl_on, int cl_off, int fl_thr, int rj_limit);
    return {4'h0, 4'(rj_limit), 8'(fl_thr), 8'(cl_off), 8'(cl_on)};
  endfunction

  function automatic bit [31:0] loop2_word(int cn0_ofs, int bit_len, int bit_count, int loss_limit);
    return {8'(loss_limit), 1'b0, 6'(bit_count), 5'(bit_len), 12'(cn0_ofs)};
  endfunction

  // CN0_OFS of an integration of the given samples, 10 log10(1 / T) in 0.1 dB
  function automatic int cn0_offset(real samples);
    return int'(100.0 * $log10(sample_rate() / samples));
  endfunction

  // Profile of a design with the lock words set
  task automatic lock_profile(int k, loop_design_t d, real samples, bit [31:0] lock0, bit [31:0] lock1);
    bit [31:0] words[LOOP_PROFILE_WORDS];
    design_profile(d, samples, sample_rate(), words);
    words[14] = lock0;
    words[15] = lock1;
    write_profile(k, words);
  endtask

  task automatic read_lock_status(int ch, output bit [31:0] value);
    rd(REG_LOCK_STATUS + 16'(4 * ch), value);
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
    int long_records;
    int sign_ref;
    grd_dump_rec last;

    add_loop_sat(0, '{port: 0, slot: 0, len: 256, boc_ratio: 0, boc_cos: 0, rho: 0.45, doppler: 1200.0,
                       doppler_dot: 0.0, data_epochs: 20}, 2.5);
    // Transitions on the first bits, so that the histogram fills within a few bits
    for (int b = 0; b < 8; b++) lgen[0].data[b] = b[0];
    samples = 256.0 / 0.45;
    d = default_design(samples, sample_rate());
    d_long = default_design(20.0 * samples, sample_rate());
    d_long.pll_bw = 0.03 * sample_rate() / (20.0 * samples);
    // Phase lock thresholds of 255 keep PL set, so the histogram depends on the data alone
    lock_profile(0, d, samples, lock0_word(3, 2, 255, 255, 4), lock1_word(30, 25, 0, 0));
    lock_profile(1, d_long, 20.0 * samples, lock0_word(3, 2, 255, 255, 4), lock1_word(30, 25, 0, 0));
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
    br = int'(status[20:16]);
    repeat (8000) @(posedge clk);
    check(got[0].size() > 0, "no dump records before bit sync");
    if (got[0].size() == 0) return;
    last = got[0][got[0].size()-1];
    expected_br = int'((longint'(last.ovl_idx) - signal_epoch(0, last) % 20 + 40) % 20);
    note($sformatf("bit sync: BR %0d, the generator's bits start at overlay index %0d", br, expected_br));
    check(br == expected_br, $sformatf("BR %0d, the data bits start at overlay index %0d", br, expected_br));

    aligned = c;
    aligned.int_epochs = 20;
    aligned.align_en = 1;
    aligned.align_res = br;
    aligned.loop[0] = loop_word0(1, 1, 0, 0, 0, 0, 0, 0);
    commit(0, aligned);
    run_for(9 * 20 * 569);
    check_all_records();

    // Long dumps close on bit edges and carry the data sign (up to the Costas sign)
    long_records = 0;
    sign_ref = 0;
    for (int k = 1; k < got[0].size(); k++) begin
      grd_dump_rec r;
      longint e;
      int sign_got;
      int sign_data;
      r = got[0][k];
      if (r.index - got[0][k-1].index < 10 * 569) continue;
      long_records++;
      e = signal_epoch(0, r);
      check(e % 20 == 0 && int'(r.ovl_idx) == br,
            $sformatf("record %0d: 20-epoch dump closes at signal epoch %0d, overlay index %0d", k, e, r.ovl_idx));
      sign_got = r.tap_i[0][23] ? -1 : 1;
      sign_data = lgen[0].data[((e / 20) - 1) % lgen[0].data.size()] ? -1 : 1;
      if (sign_ref == 0) sign_ref = sign_got * sign_data;
      check(sign_got * sign_data == sign_ref, $sformatf("record %0d: prompt sign %0d against data bit sign %0d", k,
                                                        sign_got, sign_data));
    end
    note($sformatf("%0d aligned 20-epoch records after the commit", long_records));
    check(long_records >= 6, $sformatf("only %0d aligned 20-epoch records", long_records));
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

    add_loop_sat(0, '{port: 0, slot: 0, len: 300, boc_ratio: 0, boc_cos: 0, rho: 0.41, doppler: 1800.0,
                       doppler_dot: 0.0, data_epochs: 0}, 2.5);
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
    check(locked > 20, $sformatf("only %0d records with code lock before the signal was removed", locked));
    rd(ch_reg(0, REG_CH_STATE), value);
    note($sformatf("CH_STATE 0x%h", value));
    check(!value[0] && value[3:1] == 3'(STOP_LOCK), $sformatf("channel 0 CH_STATE 0x%h, expected stopped with reason LOCK",
                                                             value));
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_REACQ], $sformatf("IRQ_REACQ not set (IRQ_STATUS 0x%h)", value));
    read_lock_status(0, value);
    note($sformatf("LOCK_STATUS 0x%h", value));
    check(value[25] && !value[26] && !value[11], $sformatf("LOCK_STATUS 0x%h: expected loss of lock without code lock",
                                                           value));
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

    add_loop_sat(0, '{port: 0, slot: 0, len: 256, boc_ratio: 2, boc_cos: 1, rho: 0.1237, doppler: -300.0,
                       doppler_dot: 0.0, data_epochs: 0}, 2.5);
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
          check(real_abs(range_err) < 0.5, $sformatf("%s record %0d: ambiguity valid with the range %0.3f sub-chip off",
                                                     (source == 0) ? "device" : "model", k, range_err));
        end
      end
      note($sformatf("%s: %0d re-jumps, %0d corrections, %0d records a sub-chip off, ambiguity valid in %0d of %0d records",
                     (source == 0) ? "device" : "model", rejumps, corrections, off_records, valid_records, count));
      check(rejumps >= 1, $sformatf("%s: no re-jump out of the false lock", (source == 0) ? "device" : "model"));
      check(off_records >= 3, $sformatf("testbench: only %0d records with the range a sub-chip off", off_records));
      check(valid_records >= 5, $sformatf("%s: ambiguity valid in only %0d records", (source == 0) ? "device" : "model",
                                          valid_records));
    end
  endtask

  initial begin
    watchdog_cycles = 4_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "bitsync";
    #1;
    loop_init();
    case (case_name)
      "bitsync": case_bitsync();
      "loss": case_loss();
      "ambiguity": case_ambiguity();
      default: fail($sformatf("unknown case %s", case_name));
    endcase
    finish_test();
  end
endmodule
