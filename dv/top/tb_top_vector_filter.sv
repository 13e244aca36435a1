// A small vector filter steering every channel of port 0 through the command ring
module tb_top_vector_filter;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"
  `include "host/grd_host_rings.svh"
  `include "host/grd_host_track.svh"
  `include "host/grd_host_vector.svh"

  localparam bit [31:0] CMD_BASE = 32'h4000_0000;
  localparam bit [31:0] DUMP_BASE = 32'h9000_0000;
  localparam int        CHANNELS = 5;
  localparam longint    RUN_SAMPLES = 20 * 32736;
  localparam longint    SETTLE_SAMPLES = 10 * 32736;
  localparam longint    MARGIN = 1500;
  // Bounds after the settling time; the carrier loop is a frequency lock, so its phase is free
  localparam real       CODE_BOUND = 0.05;
  localparam real       FREQ_BOUND = 15.0;

  initial begin
    longint unsigned now_index;
    longint unsigned start_index;
    longint unsigned w_end[NP];
    grd_host_rec recs[$];
    grd_cmd_counts_t counts;

    watchdog_cycles = 12_000_000;
    fe = new(NP);
    image = new();
    cmds = new(NC);
    for (int ch = 0; ch < NC; ch++) runners[ch] = new(ch, image);
    #1;
    gen.noise_sigma[0] = 4.0;
    gen.noise_sigma[1] = 0.0;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);

    // Geometry and the receiver's true offsets from the filter's start
    vector_setup(CHANNELS, 0.7);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      cfgs[ch] = host_cfg(ch, CTRL_VECTOR);
      write_shadow(ch, cfgs[ch]);
    end
    dring_setup(DUMP_BASE, 16);
    cring_setup(CMD_BASE, 13);
    host_anchor();

    // START every channel where the filter's start state puts it
    read_tb_now(now_index);
    start_index = al(now_index + 2000);
    for (int ch = 0; ch < CHANNELS; ch++) host_send(ch, vector_start(ch, start_index + 4 * longint'(test_rng.range(0, 2000))));
    cring_kick();

    while (now_index < start_index + RUN_SAMPLES) begin
      wait_samples(0, 1024);
      recs.delete();
      dring_poll(recs);
      read_tb_now(now_index);
      foreach (recs[k]) begin
        int ch;
        grd_meas_t m;
        ch = recs[k].ch;
        if (ch >= CHANNELS) begin
          fail($sformatf("record for channel %0d, which the host did not start", ch));
          continue;
        end
        host_recs[ch].push_back(recs[k]);
        m = host_measure(ch, recs[k]);
        host_account(ch, recs[k], 1);
        vector_measure(ch, m);
      end

      // One filter round when every channel has reported since the last one
      if (vector_round(now_index)) begin
        for (int ch = 0; ch < CHANNELS; ch++) vector_command(ch, now_index, MARGIN, 1);
        cring_kick();
      end
    end
    cring_wait(cring_wptr, 20_000, "last commands");

    read_cmd_counts(counts);
    for (int r = 1; r <= 6; r++) check(counts.rej[r] == 0, $sformatf("%0d commands rejected with reason %0d", counts.rej[r], r));
    check(counts.accepted == host_cmds, $sformatf("ACCEPT_COUNT %0d for %0d commands", counts.accepted, host_cmds));
    check(counts.ring_drops == 0, "command ring drops");
    rd_expect(ring_reg(RING_DUMP, REG_RING_DROPS), 0, "dump ring drops");
    vector_report();
    check(rounds >= RUN_SAMPLES / 32736 - 4, $sformatf("only %0d filter rounds", rounds));
    for (int ch = 0; ch < CHANNELS; ch++) begin
      host_print_errors(ch);
      host_bounds(ch, start_index + SETTLE_SAMPLES, CODE_BOUND, 0.5, FREQ_BOUND, "vector filter");
    end

    run_models(w_end);
    for (int ch = 0; ch < CHANNELS; ch++) host_compare_model(ch, 256 * ((w_end[0] >> 8) - 4));
    note($sformatf("%0d records, %0d commands, %0d filter rounds", host_records, host_cmds, rounds));
    finish_test();
  end
endmodule
