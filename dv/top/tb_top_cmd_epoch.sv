// Ring commands on and around dump epochs, every record against the channel model
module tb_top_cmd_epoch;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "host/grd_host_rings.svh"
  `include "host/grd_host_track.svh"

  localparam bit [31:0] CMD_BASE = 32'h4000_0000;
  localparam bit [31:0] DUMP_BASE = 32'h9000_0000;
  localparam int        CHANNELS = 6;
  localparam longint    RUN_SAMPLES = 160_000;
  localparam longint    MARGIN = 700;

  longint unsigned last_target[NC] = '{default: 0};
  int              kind_count[6] = '{default: 0};
  int              on_epoch_vector = 0;
  int              step_dumps = 0;
  longint unsigned epoch_targets[NC][$];

  function automatic real chips_per_sample(int ch);
    return 0.40 + 0.012 * ch;
  endfunction

  // Next command of a channel: a target picked relative to its next epoch
  function automatic grd_cmd_words_t epoch_cmd(int ch, longint unsigned from);
    longint unsigned epoch;
    longint unsigned target;
    int kind;
    bit [3:0] flags;
    real step;
    real rate;
    epoch = trk[ch].next_epoch(from);
    kind = test_rng.range(0, 5);
    kind_count[kind]++;
    flags = 4'b0000;
    step = 0.0;
    case (kind)
      0: target = al(epoch);
      1: begin
        target = al(epoch);
        flags = 4'b0011;
        step = 0.05 + 0.3 * test_rng.uniform();
      end
      2: begin
        target = al(epoch);
        flags = 4'b0010;
        step = -(0.05 + 1.9 * test_rng.uniform());
      end
      3: begin
        target = al(epoch) - 4;
        flags = 4'b0010;
        step = 1.0 + 0.95 * test_rng.uniform();
      end
      4: target = al(epoch) + 4;
      default: target = epoch & ~64'hFF;
    endcase
    if (target < from) target = al(epoch);
    if (kind <= 2) epoch_targets[ch].push_back(target);
    rate = chips_per_sample(ch) + 0.004 * (test_rng.uniform() - 0.5);
    return host_cmd(OP_RATE, ch, target, 48'(longint'((2.0 * test_rng.uniform() - 1.0) * 1.0e-4 * HOST_TWO_POW48)),
                    host_rate_word(rate), 0, 48'(longint'(0.2 * test_rng.uniform() * HOST_TWO_POW48)),
                    64'(longint'(step * HOST_TWO_POW48)), 0, flags);
  endfunction

  initial begin
    longint unsigned now_index;
    longint unsigned start_index;
    longint unsigned w_end[NP];
    grd_host_rec recs[$];
    grd_cmd_counts_t counts;

    watchdog_cycles = 6_000_000;
    fe = new(NP);
    image = new();
    cmds = new(NC);
    for (int ch = 0; ch < NC; ch++) runners[ch] = new(ch, image);
    #1;
    gen.noise_sigma[0] = 3.0;
    gen.noise_sigma[1] = 0.0;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);

    // Codes of 256 chips at about 0.4 chips per sample: an epoch every 550 to 640 samples
    for (int ch = 0; ch < CHANNELS; ch++) begin
      sats[ch] = gen.add_sat(0, ch, 256, 1.2, -1500.0 + 600.0 * ch);
      sats[ch].chip_rate = chips_per_sample(ch) * samples_per_second(0);
      load_code(ch, sats[ch].code, image);
      sat_of[ch] = ch;
      len_of[ch] = 256;
      host_on[ch] = 1;
      trk[ch] = new(ch);
      cfgs[ch] = default_cfg(0, ch, 256);
      cfgs[ch].ctrl = CTRL_VECTOR;
      cfgs[ch].shift = 2;
      write_shadow(ch, cfgs[ch]);
    end
    dring_setup(DUMP_BASE, 16);
    cring_setup(CMD_BASE, 14);
    host_anchor();

    read_tb_now(now_index);
    start_index = al(now_index + 1500);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      longint unsigned target;
      target = start_index + 4 * longint'(test_rng.range(0, 300));
      host_send(ch, host_start_words(ch, target, 0.1 * (test_rng.uniform() - 0.5), 20.0 * (test_rng.uniform() - 0.5),
                                     test_rng.uniform()));
      last_target[ch] = target;
    end
    cring_kick();

    // At most two commands outstanding per channel, each in a later block than the last
    while (now_index < start_index + RUN_SAMPLES) begin
      bit sent;
      wait_samples(0, 96 + test_rng.range(0, 64));
      recs.delete();
      dring_poll(recs);
      read_tb_now(now_index);
      foreach (recs[k]) begin
        int ch;
        ch = recs[k].ch;
        if (ch >= CHANNELS) begin
          fail($sformatf("record for channel %0d, which the host did not start", ch));
          continue;
        end
        host_recs[ch].push_back(recs[k]);
        host_account(ch, recs[k], 1);
        for (int m = 0; m < epoch_targets[ch].size(); m++)
          if (recs[k].index >= epoch_targets[ch][m] && recs[k].index < epoch_targets[ch][m] + 4) on_epoch_vector++;
      end
      sent = 0;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        int outstanding;
        outstanding = (start_index + 1024 + 4 * 300 >= now_index) ? 1 : 0;
        // A command stays queued until its pass, which may run up to four blocks behind
        for (int k = 0; k < trk[ch].events.size(); k++)
          if (!trk[ch].events[k].is_loop && trk[ch].events[k].index + 1024 >= now_index) outstanding++;
        if (outstanding < 2 && last_target[ch] < now_index + 3000) begin
          longint unsigned from;
          grd_cmd_words_t words;
          from = al(now_index + MARGIN);
          if (from <= ((last_target[ch] | 64'hFF) + 1)) from = (last_target[ch] | 64'hFF) + 1;
          words = epoch_cmd(ch, from);
          last_target[ch] = {words[3], words[2]};
          host_send(ch, words);
          sent = 1;
        end
      end
      if (sent) cring_kick();
    end
    cring_wait(cring_wptr, 20_000, "last commands");
    repeat (20_000) @(posedge clk);
    recs.delete();
    dring_poll(recs);
    foreach (recs[k]) if (recs[k].ch < CHANNELS) begin
      host_recs[recs[k].ch].push_back(recs[k]);
      host_account(recs[k].ch, recs[k], 1);
    end

    read_cmd_counts(counts);
    for (int r = 1; r <= 6; r++) check(counts.rej[r] == 0, $sformatf("%0d commands rejected with reason %0d", counts.rej[r], r));
    check(counts.accepted == host_cmds, $sformatf("ACCEPT_COUNT %0d for %0d commands", counts.accepted, host_cmds));
    rd_expect(ring_reg(RING_DUMP, REG_RING_DROPS), 0, "dump ring drops");

    run_models(w_end);
    for (int ch = 0; ch < CHANNELS; ch++) host_compare_model(ch, 256 * ((w_end[0] >> 8) - 4));
    note($sformatf("%0d records, %0d commands (on the epoch vector %0d, with forward step %0d, backward step %0d, one vector early %0d, one late %0d, at a pass start %0d), %0d records closed on a command's epoch vector",
                   host_records, host_cmds, kind_count[0], kind_count[1], kind_count[2], kind_count[3], kind_count[4],
                   kind_count[5], on_epoch_vector));
    check(on_epoch_vector >= 20, "testbench: few dumps closed on a command's epoch vector");
    finish_test();
  end
endmodule
