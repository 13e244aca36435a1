// Scalar loops closed in software at 1 kHz through the command ring
module tb_top_vector_scalar;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "host/grd_host_rings.svh"
  `include "host/grd_host_track.svh"

  localparam bit [31:0] CMD_BASE = 32'h4000_0000;
  localparam bit [31:0] DUMP_BASE = 32'h9000_0000;
  localparam int        CHANNELS = 4;
  localparam longint    RUN_SAMPLES = 20 * 32736;
  localparam longint    SETTLE_SAMPLES = 10 * 32736;
  // Loop gains per 1 ms update: share of the phase and code errors stepped out, and of the
  // frequency error taken into the frequency estimate
  localparam real       K_PHASE = 0.6;
  localparam real       K_FREQ = 0.4;
  localparam real       K_CODE = 0.5;
  localparam longint    MARGIN = 768;
  // Bounds after the settling time
  localparam real       CODE_BOUND = 0.05;
  localparam real       PHASE_BOUND = 0.08;
  localparam real       FREQ_BOUND = 10.0;

  initial begin
    longint unsigned now_index;
    longint unsigned start_index;
    longint unsigned w_end[NP];
    grd_host_rec recs[$];
    grd_cmd_counts_t counts;
    real dopplers[CHANNELS];

    watchdog_cycles = 12_000_000;
    dopplers = '{-2400.0, -700.0, 900.0, 2600.0};
    fe = new(NP);
    image = new();
    cmds = new(NC);
    for (int ch = 0; ch < NC; ch++) runners[ch] = new(ch, image);
    #1;
    gen.noise_sigma[0] = 4.0;
    gen.noise_sigma[1] = 0.0;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);

    // Satellites and channels, two with 20 ms data bits
    for (int ch = 0; ch < CHANNELS; ch++) begin
      host_sat(ch, ch, 0.7, dopplers[ch] + 40.0 * gen.rng.uniform(), (ch % 2 == 0) ? 20 : 0);
      cfgs[ch] = host_cfg(ch, CTRL_VECTOR);
      write_shadow(ch, cfgs[ch]);
    end
    dring_setup(DUMP_BASE, 16);
    cring_setup(CMD_BASE, 13);
    host_anchor();

    // START from the ring, off in code, frequency and phase
    read_tb_now(now_index);
    start_index = al(now_index + 2000);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      real code_err;
      real freq_err;
      code_err = ((ch % 2 == 0) ? 1.0 : -1.0) * (0.15 + 0.1 * test_rng.uniform());
      freq_err = ((ch < 2) ? 1.0 : -1.0) * (10.0 + 15.0 * test_rng.uniform());
      host_send(ch, host_start_words(ch, start_index + 4 * longint'(test_rng.range(0, 2000)), code_err, freq_err,
                                     test_rng.uniform()));
    end
    cring_kick();

    // Software loops, polled every 1,024 samples
    while (now_index < start_index + RUN_SAMPLES) begin
      bit sent;
      wait_samples(0, 1024);
      recs.delete();
      dring_poll(recs);
      read_tb_now(now_index);
      sent = 0;
      foreach (recs[k]) begin
        int ch;
        grd_meas_t m;
        ch = recs[k].ch;
        if (ch >= NC || !host_on[ch]) begin
          fail($sformatf("record for channel %0d, which the host did not start", ch));
          continue;
        end
        host_recs[ch].push_back(recs[k]);
        m = host_measure(ch, recs[k]);
        host_account(ch, recs[k], 1);
        host_scalar_update(ch, m, al(now_index + MARGIN), K_PHASE, K_FREQ, K_CODE);
        sent = 1;
      end
      if (sent) cring_kick();
    end
    cring_wait(cring_wptr, 20_000, "last commands");

    // Every command accepted, no record lost, every record as the commands say
    read_cmd_counts(counts);
    for (int r = 1; r <= 6; r++) check(counts.rej[r] == 0, $sformatf("%0d commands rejected with reason %0d", counts.rej[r], r));
    check(counts.accepted == host_cmds, $sformatf("ACCEPT_COUNT %0d for %0d commands", counts.accepted, host_cmds));
    check(counts.ring_drops == 0, "command ring drops");
    rd_expect(ring_reg(RING_DUMP, REG_RING_DROPS), 0, "dump ring drops");
    for (int ch = 0; ch < CHANNELS; ch++) begin
      host_print_errors(ch);
      check(err_log[ch].size() >= RUN_SAMPLES / 32736 - 2, $sformatf("channel %0d: %0d records", ch, err_log[ch].size()));
      host_bounds(ch, start_index + SETTLE_SAMPLES, CODE_BOUND, PHASE_BOUND, FREQ_BOUND, "scalar software loops");
    end

    // The same commands through the channel model
    run_models(w_end);
    for (int ch = 0; ch < CHANNELS; ch++) host_compare_model(ch, 256 * ((w_end[0] >> 8) - 4));
    note($sformatf("%0d records, %0d commands, %0d records checked against the commands", host_records, host_cmds,
                   host_records - host_mismatches));
    finish_test();
  end
endmodule
