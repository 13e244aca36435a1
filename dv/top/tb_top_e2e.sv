// All 24 channels end to end: commands, a commit mid-track, dumps checked record by record
module tb_top_e2e;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam longint unsigned RUN_SAMPLES = 16000;

  bit consuming = 1;

  initial begin
    longint unsigned base;
    longint unsigned now;
    longint unsigned w_end[NP];
    longint unsigned tic_index;
    grd_tb_cfg_t next_cfg[NC];
    bit [31:0] value;
    grd_cmd_words_t words;
    grd_cmd_words_t start_cmd[NC];
    longint unsigned frozen_write_at;
    bit [1:0] frozen_resp;
    bit [31:0] frozen_writes;

    watchdog_cycles = 600_000;
    #1;
    e2e_init(0);
    // DC removal and blanking on port 0 and the notch enable on port 1 shape the buffer samples
    gen.dc_i[0] = 1.7;
    gen.dc_q[0] = -0.9;
    gen.pulse_amp[0] = 20.0;
    gen.pulse_period[0] = 37.0e-6;
    gen.pulse_width[0] = 0.8e-6;
    anchor_ports('{32'h0000_0161, 32'h0000_0200}, '{32'd13000, 32'd0});
    base = (anchor_w[0] + 3) & ~64'd3;

    // Channels 1 and 5 start in opposite BOC modes for the commit; channel 10 integrates over
    // three overlay epochs, so that an aligned commit can cut one short
    cfgs[1].track = TRACK_DE;
    cfgs[5].track = TRACK_BJ;
    cfgs[10].int_epochs = 3;
    foreach (cfgs[ch])
      if (ch == 1 || ch == 5 || ch == 10) begin
        write_shadow(ch, cfgs[ch]);
        cmds.shadow[ch] = to_shadow(cfgs[ch]);
      end

    // START every channel, spread over several blocks and offsets
    for (int ch = 0; ch < NC; ch++) begin
      start_cmd[ch] = start_words(ch, base + 800 + 4 * (37 * ch % 97) + 64 * ch, (ch % 4 == 3) ? 0.4 : 0.0);
      send(start_cmd[ch], $sformatf("START channel %0d", ch));
    end
    for (int ch = 0; ch < NC; ch++) cmds.running[ch] = 1;

    fork
      while (consuming) begin
        repeat (3000) @(posedge clk);
        if (consuming) ring_consume();
      end
    join_none

    // Commands in flight: steps and new rates, a late one, START of a running channel
    wait_samples(0, 2500);
    read_tb_now(now);
    words = make_cmd(OP_RATE, 2, (now + 1500) & ~64'd3, 48'h0000_0100_0000, rate_word(sat_rho[2] + 0.001), 0,
                     48'h4000_0000_0000, 64'h0000_B333_3333_3333, 0, 4'b0011);
    send(words, "RATE with carrier and code steps on channel 2");
    words = make_cmd(OP_RATE, 7, (now + 1700) & ~64'd3, 48'hFFFF_FF00_0000, rate_word(sat_rho[7]), 0,
                     0, -64'sh0001_E666_6666_6666, 0, 4'b0010);
    send(words, "RATE with a backward code step on channel 7");
    words = make_cmd(OP_RATE, 9, (now + 2048) & ~64'hFF, 48'h0, rate_word(sat_rho[1] - 0.002),
                     rate_word(2.0 * (sat_rho[1] - 0.002)), 0, 0, 64'h0000_2000_0000_0000, 4'b1100);
    send(words, "RATE with subcarrier step and rate on channel 9");
    words = make_cmd(OP_RATE, 0, now - 1000, 48'h0, rate_word(sat_rho[0]), 0, 0, 0, 0, 4'b0000);
    send(words, "late RATE", 0);
    send(start_words(11, (now + 2600) & ~64'd3, 0.25), "START of running channel 11");
    run_settle[11].push_back((now + 2600) & ~64'hFF);

    // Commit mid-track: modes, tap tables, integration and shift change at the first dump epoch
    // after the tic (double estimator to bump-jumping on 1, back on 5)
    read_tb_now(now);
    tic_index = (now + 2500) & ~64'd3;
    foreach (next_cfg[ch]) next_cfg[ch] = cfgs[ch];
    next_cfg[1].track = TRACK_BJ;
    next_cfg[4].track = TRACK_CONV;
    next_cfg[4].int_epochs = 2;
    next_cfg[5].track = TRACK_DE;
    for (int j = 0; j < TAPS; j++) begin
      next_cfg[1].code_ofs[j] = (j - 4) * 96;
      next_cfg[5].sc_ofs[j] = (j % 2) * 128 - 64;
    end
    next_cfg[12].shift = 7;
    // Aligned commit on channel 10 at an epoch two or three after the tic that closes no integration
    begin
      bit [127:0] position;
      longint unsigned epoch;
      position = 128'({start_cmd[10][13], start_cmd[10][12]}) +
                 128'({start_cmd[10][7][15:0], start_cmd[10][6]}) * 128'(tic_index - {start_cmd[10][3], start_cmd[10][2]});
      epoch = 64'(position / (128'(cfgs[10].len) << 48)) + 2;
      if (epoch % 3 == 0) epoch++;
      next_cfg[10].align_en = 1;
      next_cfg[10].align_res = 32'(epoch % 20);
      next_cfg[10].int_epochs = 1;
    end
    foreach (next_cfg[ch]) if (ch == 1 || ch == 4 || ch == 5 || ch == 10 || ch == 12) write_shadow(ch, next_cfg[ch]);
    wr(REG_TIC_NEXT_LO, tic_index[31:0]);
    wr(REG_TIC_NEXT_HI, tic_index[63:32]);
    wr(REG_COMMIT_ARM, (32'd1 << 1) | (32'd1 << 4) | (32'd1 << 5) | (32'd1 << 10) | (32'd1 << 12));
    wr(REG_TB_CTRL, 32'h10);
    wait_samples(0, 2700);
    read_tb_now(frozen_write_at);
    axil_write(cfg_reg(12, 'h0C), 32'h5, frozen_resp);
    rd(REG_FROZEN_WRITES, frozen_writes);
    foreach (next_cfg[ch])
      if (ch == 1 || ch == 4 || ch == 5 || ch == 10 || ch == 12) begin
        runners[ch].commit_valid = 1;
        runners[ch].commit_tic = tic_index;
        runners[ch].commit_cfg = to_chan_cfg(next_cfg[ch]);
      end

    // STOP, then a new START on the stopped channel
    read_tb_now(now);
    send(make_cmd(OP_STOP, 13, 0, 0, 0, 0, 0, 0, 0), "STOP channel 13");
    runners[13].stop_valid = 1;
    runners[13].stop_block = (now >> 8) + 1;
    run_settle[13].push_back(256 * ((now >> 8) - 3));
    cmds.running[13] = 0;
    wait_samples(0, 800);
    rd(ch_reg(13, REG_CH_STATE), value);
    check(value[0] == 0 && value[3:1] == STOP_HOST, $sformatf("channel 13 CH_STATE 0x%h after STOP", value));
    read_tb_now(now);
    send(start_words(13, (now + 700) & ~64'd3, 0.0), "START of stopped channel 13");

    wait_samples(0, int'(RUN_SAMPLES) - 7000);
    read_tb_now(now);
    repeat (3000) @(posedge clk);
    consuming = 0;
    ring_consume();

    // Expected records from the model
    run_models(w_end);
    for (int ch = 0; ch < NC; ch++) begin
      int flagged;
      flagged = 0;
      for (int k = 0; k < got[ch].size(); k++) if (got[ch][k].flags[DFLAG_COMMIT]) flagged++;
      note($sformatf("channel %0d: %0d records, %0d model dumps, %0d commits%s", ch, got[ch].size(),
                     runners[ch].dumps.size(), flagged, (got[ch].size() != 0) ? {", last ", got[ch][got[ch].size()-1].show()} : ""));
      compare_channel(ch, 256 * ((now >> 8) - 3));
      check_invariants(ch);
    end
    // The shadow of channel 12 stays frozen from the tic until its switch sample
    for (int k = 0; k < runners[12].dumps.size(); k++)
      if (runners[12].dumps[k].flags[DFLAG_COMMIT]) begin
        if (runners[12].dumps[k].index > frozen_write_at + 256)
          check(frozen_resp == AXI_RESP_SLVERR && frozen_writes == 1,
                $sformatf("write to the frozen shadow of channel 12 answered %0d, FROZEN_WRITES %0d", frozen_resp,
                          frozen_writes));
        else
          $display("frozen-shadow write not checked: channel 12 switched at %0d, write at %0d",
                   runners[12].dumps[k].index, frozen_write_at);
      end
    rd(ring_reg(RING_DUMP, REG_RING_STATUS), value);
    check(value[1:0] == 0, $sformatf("dump ring status 0x%h", value));
    rd_expect(ring_reg(RING_DUMP, REG_RING_DROPS), 0, "dump ring drops");
    foreach (mem_bursts[k]) begin
      check(mem_bursts[k].addr == RING_BASE + 32'((16 * DUMP_BEATS * k) % (1 << RING_LOG2)) &&
            mem_bursts[k].beats == DUMP_BEATS &&
            mem_bursts[k].id == RING_DUMP, $sformatf("burst %0d at 0x%h, %0d beats, id %0d", k, mem_bursts[k].addr,
                                                     mem_bursts[k].beats, mem_bursts[k].id));
    end
    begin
      int flag_count[4];
      foreach (flag_count[f]) flag_count[f] = 0;
      for (int ch = 0; ch < NC; ch++)
        for (int k = 0; k < got[ch].size(); k++)
          for (int f = 0; f < 4; f++) if (got[ch][k].flags[f]) flag_count[f]++;
      note($sformatf("records with SAT %0d, FIRST %0d, SHORT %0d, COMMIT %0d", flag_count[0], flag_count[1],
                     flag_count[2], flag_count[3]));
      check(flag_count[3] == 5 && flag_count[2] >= 1, "testbench: the five commits or the short one did not happen");
    end
    note($sformatf("%0d dump records checked; port 0 model blanked %0d samples, DC estimate 0x%h", ring_records,
                   fe.ports[0].blank_count, fe.ports[0].dc_est()));
    check(fe.ports[0].blank_count > 0, "testbench: no sample was blanked on port 0");
    finish_test();
  end
endmodule
