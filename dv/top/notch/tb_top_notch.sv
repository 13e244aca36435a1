// Notch filters end to end: live frequencies and every buffer sample (through channel dumps)
// against the front-end model, and the figures against the double-precision filter;
// +CASE=<name> picks the stimulus
module tb_top_notch;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam bit [15:0] REG_NOTCH_CFG = 16'h0124;
  localparam bit [15:0] REG_NOTCH_FREQ = 16'h0128;
  localparam bit [31:0] NOTCH_OFF = 32'h0000_1260;
  localparam int TONE_SLOT = 40;
  localparam int LEN = 256;
  localparam int START_LEAD = 512;
  localparam int EARLY_STEP = 100;
  localparam int EARLY_END = 3000;
  localparam int LATE_STEP = 1000;

  typedef struct {
    int              ch;
    int              port;
    string           kind;
    longint unsigned target;
    bit [47:0]       carr_phase;
    bit [47:0]       carr_rate;
    bit [63:0]       code_phase;
    bit [47:0]       code_rate;
    int              slot;
    int              shift;
  } notch_chan_t;

  string                  case_name;
  int                     run_samples;
  bit              [31:0] notch_cfg       [NP] [NOTCHES];
  real                    notch_start_hz  [NP] [NOTCHES];
  longint unsigned        enable_edge     [NP];
  longint unsigned        enable_w        [NP];
  notch_chan_t            chans           [ $];
  bit                     consuming = 1;
  int                     checkpoints = 0;

  function automatic bit [31:0] notch_word(int radius, int step);
    return 32'h1 | (32'(radius) << 4) | (32'(step) << 8);
  endfunction

  // Frequency in 2^-24 cycles per sample and in 2^-48 cycles per sample at port p's actual rate
  function automatic longint freq_w(int p, real hz);
    return longint'(hz * smp_period[p] * 1.0e-9 * 16777216.0);
  endfunction

  function automatic bit [47:0] carr_word(int p, real hz);
    return 48'(longint'(hz * smp_period[p] * 1.0e-9 * 281474976710656.0));
  endfunction

  // Tones, notch settings and channels of each case
  task automatic setup_case();
    gen.sats.delete();
    for (int p = 0; p < NP; p++) begin
      gen.noise_sigma[p] = 3.0;
      gen.cw_amp[p] = 0.0;
      gen.dc_i[p] = 0.0;
      gen.dc_q[p] = 0.0;
      gen.pulse_amp[p] = 0.0;
      for (int k = 0; k < NOTCHES; k++) begin
        notch_cfg[p][k] = NOTCH_OFF;
        notch_start_hz[p][k] = 0.0;
      end
    end
    run_samples = 20000;
    case (case_name)
      "one": begin
        gen.cw_amp[0] = 8.0;
        gen.cw_freq[0] = 2.0e6;
        notch_cfg[0][0] = notch_word(6, 18);
        notch_start_hz[0][0] = 1.9e6;
      end
      "two": begin
        gen.cw_amp[0] = 8.0;
        gen.cw_freq[0] = 2.0e6;
        gen.cw2_amp[0] = 6.0;
        gen.cw2_freq[0] = -3.3e6;
        notch_cfg[0][0] = notch_word(6, 18);
        notch_cfg[0][1] = notch_word(6, 18);
        notch_start_hz[0][0] = 1.95e6;
        notch_start_hz[0][1] = -3.25e6;
      end
      "sweep": begin
        // Set once the enable time is known
        gen.cw_amp[0] = 8.0;
        notch_cfg[0][0] = notch_word(6, 18);
        notch_start_hz[0][0] = 1.9e6;
      end
      "beside": begin
        gen.cw_amp[0] = 8.0;
        gen.cw_freq[0] = 2.0e6;
        notch_cfg[0][0] = notch_word(6, 18);
        notch_start_hz[0][0] = 1.9e6;
        notch_cfg[1][0] = notch_word(4, 12);
        notch_cfg[1][1] = notch_word(8, 20);
        notch_start_hz[1][0] = 1.0e6;
        notch_start_hz[1][1] = -2.0e6;
      end
      "reset": begin
        gen.cw_amp[0] = 8.0;
        gen.cw_freq[0] = 2.0e6;
        gen.cw_amp[1] = 8.0;
        gen.cw_freq[1] = -1.2e6;
        notch_cfg[0][0] = notch_word(6, 18);
        notch_start_hz[0][0] = 1.9e6;
        notch_cfg[1][0] = notch_word(6, 18);
        notch_start_hz[1][0] = -1.1e6;
        notch_cfg[1][1] = notch_word(5, 16);
        notch_start_hz[1][1] = 3.0e6;
        run_samples = 16000;
      end
      "snr": begin
        grd_sat copy;
        for (int p = 0; p < NP; p++) begin
          gen.cw_amp[p]  = 8.0;
          gen.cw_freq[p] = 1.5e6;
        end
        notch_cfg[0][0] = notch_word(6, 18);
        notch_start_hz[0][0] = 1.45e6;
        // One satellite, seen on both ports
        sats[0] = gen.add_sat(0, 1, LEN, 1.0, 1200.0);
        sats[0].chip_rate = 0.25e9 / smp_period[0];
        copy = new();
        copy.port = 1;
        copy.code_slot = 1;
        copy.len = LEN;
        copy.code = sats[0].code;
        copy.amp = sats[0].amp;
        copy.chip_rate = sats[0].chip_rate;
        copy.code_phase0 = sats[0].code_phase0;
        copy.carr_freq = sats[0].carr_freq;
        copy.carr_phase0 = sats[0].carr_phase0;
        gen.sats.push_back(copy);
        sats[1] = copy;
        load_code(1, sats[0].code, image);
        run_samples = 40000;
      end
      default: begin
        $display("TEST FAILED: unknown case '%s'", case_name);
        $fatal(1, "unknown case");
      end
    endcase
  endtask

  // Notch registers written and the ports anchored with the sample clocks held
  task automatic enable_notches();
    longint unsigned w[NP];
    smp_pause();
    for (int p = 0; p < NP; p++) begin
      wr(port_reg(p, REG_PORT_CTRL), 0);
      wr(port_reg(p, REG_BLANK_THR), 0);
      for (int k = 0; k < NOTCHES; k++) begin
        wr(port_reg(p, REG_NOTCH_FREQ + 16'(8 * k)), 32'(freq_w(p, notch_start_hz[p][k])));
        wr(port_reg(p, REG_NOTCH_CFG + 16'(8 * k)), notch_cfg[p][k]);
      end
    end
    read_write_indexes(32'h0, w);
    check_aligned(0, w[0], 1, w[1], "anchor");
    for (int p = 0; p < NP; p++) begin
      anchor_edge[p] = smp_edges[p];
      anchor_w[p] = w[p];
      enable_edge[p] = smp_edges[p];
      enable_w[p] = w[p];
      fed_edge[p] = smp_edges[p];
      fe.ports[p].come_up(w[p]);
      fe.ports[p].set_port_ctrl(0);
      fe.ports[p].blank_thr = 0;
      for (int k = 0; k < NOTCHES; k++) begin
        fe.ports[p].notch[k].write_freq(32'(freq_w(p, notch_start_hz[p][k])));
        fe.ports[p].notch[k].write_cfg(notch_cfg[p][k]);
        rd_expect(port_reg(p, REG_NOTCH_CFG + 16'(8 * k)), fe.ports[p].notch[k].cfg_word(),
                  $sformatf("port %0d NOTCH_CFG %0d", p, k));
        rd_expect(port_reg(p, REG_NOTCH_FREQ + 16'(8 * k)), fe.ports[p].notch[k].freq_word(),
                  $sformatf("port %0d NOTCH_FREQ %0d before the first sample", p, k));
      end
    end
    // The sweep starts at 1.9 MHz on the first sample after the enable and rises 200 kHz over the run
    if (case_name == "sweep") begin
      real t0;
      t0 = (smp_log[0][enable_edge[0]-1].t + smp_period[0]) * 1.0e-9;
      gen.cw_sweep[0] = 200.0e3 / (real'(run_samples) * smp_period[0] * 1.0e-9);
      gen.cw_freq[0] = 1.9e6 - gen.cw_sweep[0] * t0;
    end
    // The settings reach the filters a few cycles after the writes
    repeat (50) @(posedge clk);
    smp_resume();
  endtask

  function automatic void add_chan(int ch, int p, string kind, real hz, int slot,
                                   bit [63:0] code_phase, bit [47:0] code_rate, int shift);
    notch_chan_t c;
    c.ch = ch;
    c.port = p;
    c.kind = kind;
    c.target = (enable_w[p] + START_LEAD + 4 * 64'(ch)) & ~64'd3;
    c.carr_phase = 48'(test_rng.next64());
    c.carr_rate = carr_word(p, hz);
    c.code_phase = code_phase;
    c.code_rate = code_rate;
    c.slot = slot;
    c.shift = shift;
    chans.push_back(c);
  endfunction

  task automatic start_chans();
    foreach (chans[i]) begin
      notch_chan_t c;
      grd_cmd_words_t words;
      c = chans[i];
      cfgs[c.ch] = default_cfg(c.port, c.slot, LEN);
      cfgs[c.ch].shift = c.shift;
      // Tap 0 is the prompt, which the reference correlates
      cfgs[c.ch].code_ofs[0] = 0;
      // Vector control holds the loop terms at zero, so every NCO runs at its commanded rate
      cfgs[c.ch].ctrl = CTRL_VECTOR;
      write_shadow(c.ch, cfgs[c.ch]);
      cmds.shadow[c.ch] = to_shadow(cfgs[c.ch]);
      words = make_cmd(OP_START, c.ch, c.target, c.carr_rate, c.code_rate, 0, c.carr_phase,
                       c.code_phase, 0);
      send(words, $sformatf("START channel %0d (%s on port %0d)", c.ch, c.kind, c.port));
      cmds.running[c.ch] = 1;
    end
  endtask

  // Held: the model takes every sample so far, and the live frequencies must match it
  task automatic checkpoint(int fd);
    bit [31:0] value;
    smp_pause();
    for (int p = 0; p < NP; p++) feed_upto(p, smp_edges[p]);
    for (int p = 0; p < NP; p++)
      for (int k = 0; k < NOTCHES; k++) begin
        rd(port_reg(p, REG_NOTCH_FREQ + 16'(8 * k)), value);
        check(value == fe.ports[p].notch[k].freq_word(), $sformatf(
              "port %0d NOTCH_FREQ %0d after %0d samples reads %0d, the model has %0d",
              p,
              k,
              smp_edges[p] - enable_edge[p],
              $signed(
                  value
              ),
              $signed(
                  fe.ports[p].notch[k].freq_word()
              )
              ));
        $fwrite(fd, "freq %0d %0d %0d %0d\n", p, k, smp_edges[p] - enable_edge[p], $signed(value));
        check(fe.ports[p].notch[k].range_errors == 0, $sformatf(
              "model: port %0d notch %0d left its widths", p, k));
      end
    checkpoints++;
    smp_resume();
  endtask

  // A sample-domain reset of port p: the notches are cleared while it is down and start
  // again from their start values with the first sample after it comes up
  task automatic reset_port(int p, int down_samples);
    longint unsigned reset_edge;
    longint unsigned first_edge;
    longint unsigned w[NP];
    smp_rst_req[p] = 0;
    reset_edge = smp_edges[p];
    wait_samples(p, down_samples);
    smp_pause();
    feed_upto(p, reset_edge + 1);
    fe.ports[p].go_down();
    fed_edge[p] = smp_edges[p];
    for (int k = 0; k < NOTCHES; k++)
      rd_expect(port_reg(p, REG_NOTCH_FREQ + 16'(8 * k)), fe.ports[p].notch[k].freq_word(),
                $sformatf("port %0d NOTCH_FREQ %0d while the port is down", p, k));
    smp_resume();
    smp_rst_req[p] = 1;
    wait_samples(p, 100);
    smp_pause();
    first_edge = reset_edge + 1;
    while (smp_log[p][first_edge].in_reset) first_edge++;
    read_write_indexes(32'h0, w);
    fe.ports[p].come_up(w[p] - (smp_edges[p] - first_edge));
    fed_edge[p] = first_edge;
    feed_upto(p, smp_edges[p]);
    note($sformatf(
         "port %0d reset for %0d samples, up again at index %0d",
         p,
         first_edge - reset_edge - 1,
         w[p] - (smp_edges[p] - first_edge)
         ));
    smp_resume();
  endtask

  // Disable and enable again with the clocks held: the frequency returns to its start value
  task automatic toggle_notch(int p, int k);
    smp_pause();
    for (int q = 0; q < NP; q++) feed_upto(q, smp_edges[q]);
    wr(port_reg(p, REG_NOTCH_CFG + 16'(8 * k)), notch_cfg[p][k] & ~32'h1);
    fe.ports[p].notch[k].write_cfg(notch_cfg[p][k] & ~32'h1);
    repeat (20) @(posedge clk);
    rd_expect(port_reg(p, REG_NOTCH_FREQ + 16'(8 * k)), fe.ports[p].notch[k].freq_word(), $sformatf(
              "port %0d NOTCH_FREQ %0d after the disable", p, k));
    wr(port_reg(p, REG_NOTCH_CFG + 16'(8 * k)), notch_cfg[p][k]);
    fe.ports[p].notch[k].write_cfg(notch_cfg[p][k]);
    repeat (50) @(posedge clk);
    smp_resume();
  endtask

  function automatic string build_dir();
    int fd;
    int ch;
    string entry;
    fd = $fopen("/proc/self/environ", "r");
    if (fd == 0) return "build";
    entry = "";
    do begin
      ch = $fgetc(fd);
      if (ch <= 0) begin
        if (entry.len() > 6 && entry.substr(0, 5) == "BUILD=") begin
          $fclose(fd);
          return entry.substr(6, entry.len() - 1);
        end
        entry = "";
      end else begin
        entry = $sformatf("%s%c", entry, ch);
      end
    end while (ch != -1);
    $fclose(fd);
    return "build";
  endfunction

  initial begin
    longint unsigned now;
    longint unsigned w_end[NP];
    longint unsigned done;
    string path;
    string simulator;
    int fd;
    bit ones[];

    watchdog_cycles = 3_000_000;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "";
    #1;
    e2e_init(0);
    setup_case();
    ones = new[LEN];
    foreach (ones[k]) ones[k] = 0;
    load_code(TONE_SLOT, ones, image);

`ifdef VERILATOR
    simulator = "verilator";
`else
    simulator = "sim";
`endif
    path = $sformatf("%s/notch_records/%s_%s_%0d.txt", build_dir(), case_name, simulator, seed);
    void'($system({"mkdir -p \"$(dirname '", path, "')\""}));
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", path);
    $fwrite(fd, "case %s\n", case_name);

    enable_notches();
    for (int p = 0; p < NP; p++) begin
      for (int k = 0; k < NOTCHES; k++)
      $fwrite(
          fd,
          "notch %0d %0d %0d %0d %0d %0d\n",
          p,
          k,
          notch_cfg[p][k][0],
          fe.ports[p].notch[k].radius,
          fe.ports[p].notch[k].step,
          fe.ports[p].notch[k].start
      );
      // The reset case changes the state behind the double-precision filter's back, so it is
      // held to the model alone
      if (gen.cw_amp[p] != 0.0 && case_name != "reset")
        $fwrite(
            fd, "tone %0d %0.17g %0.17g %0.17g\n", p, gen.cw_amp[p], gen.cw_freq[p], gen.cw_sweep[p]
        );
      if (gen.cw2_amp[p] != 0.0)
        $fwrite(fd, "tone2 %0d %0.17g %0.17g\n", p, gen.cw2_amp[p], gen.cw2_freq[p]);
    end

    // Satellite code phases need a logged edge after the anchor
    for (int p = 0; p < NP; p++) wait_samples(p, 2);

    // Tone detectors (all-ones code at the tone), channels on random codes, satellites
    // The reset case keeps its channels off port 1, which goes down
    case (case_name)
      "reset": add_chan(0, 0, "tone", 2.0e6, TONE_SLOT, 0, 48'h4000_0000_0000, 0);
      "one", "beside": begin
        add_chan(0, 0, "tone", 2.0e6, TONE_SLOT, 0, 48'h4000_0000_0000, 0);
        add_chan(2, 1, "tone_clean", 2.0e6, TONE_SLOT, 0, 48'h4000_0000_0000, 0);
      end
      "two": begin
        add_chan(0, 0, "tone", 2.0e6, TONE_SLOT, 0, 48'h4000_0000_0000, 0);
        add_chan(1, 0, "tone2", -3.3e6, TONE_SLOT, 0, 48'h4000_0000_0000, 0);
      end
      "snr": begin
        add_chan(0, 0, "tone", 1.5e6, TONE_SLOT, 0, 48'h4000_0000_0000, 0);
        for (int p = 0; p < NP; p++) begin
          add_chan(5 + p, p, "sat", 1200.0, 1, 0, 48'h4000_0000_0000, 2);
          chans[chans.size()-1].code_phase = code_phase_at(p, p, chans[chans.size()-1].target, 0.0);
        end
      end
      default: ;
    endcase
    for (int p = 0; p < ((case_name == "reset") ? 1 : NP); p++)
    add_chan(3 + p * 4, p, "plain", 0.0, 0, {16'(test_rng.range(0, LEN - 1)), 48'(test_rng.next64())
             }, rate_word(0.3 + 0.01 * test_rng.range(0, 10)), test_rng.range(0, 3));
    start_chans();

    fork
      while (consuming) begin
        repeat (3000) @(posedge clk);
        if (consuming) ring_consume();
      end
    join_none

    // Live frequencies, closely while the notches pull in and then every 1,000 samples
    done = 0;
    while (done < run_samples) begin
      int step;
      step = (done < EARLY_END) ? EARLY_STEP : LATE_STEP;
      wait_samples(0, step - int'((smp_edges[0] - enable_edge[0]) - done));
      done += step;
      checkpoint(fd);
      if (case_name == "reset" && done == 6000) reset_port(1, 60);
      if (case_name == "reset" && done == 11000) toggle_notch(0, 0);
    end

    // Every dump against the model, which also runs the notch filters
    read_tb_now(now);
    repeat (3000) @(posedge clk);
    consuming = 0;
    ring_consume();
    run_models(w_end);
    foreach (chans[i]) begin
      notch_chan_t c;
      c = chans[i];
      compare_channel(c.ch, 256 * ((now >> 8) - 3));
      check_invariants(c.ch);
      check(got[c.ch].size() >= 10, $sformatf(
            "testbench: channel %0d has %0d records", c.ch, got[c.ch].size()));
      $fwrite(fd, "chan %0d %0d %s %0d %0d %0d %0d %0d %0d %0d\n", c.ch, c.port, c.kind,
              c.target - enable_w[c.port], c.carr_phase, $signed(c.carr_rate), c.code_phase,
              c.code_rate, LEN, c.shift);
      if (c.kind == "sat") begin
        string bits;
        bits = "";
        for (int k = 0; k < LEN; k++) bits = {bits, sats[c.port].code[k] ? "1" : "0"};
        $fwrite(fd, "code %0d %s\n", c.ch, bits);
      end
      for (int k = 0; k < got[c.ch].size(); k++)
      $fwrite(
          fd,
          "dump %0d %0d %0d %0d %0d\n",
          c.ch,
          got[c.ch][k].index - enable_w[c.port],
          got[c.ch][k].flags[DFLAG_FIRST],
          $signed(
              got[c.ch][k].tap_i[0]
          ),
          $signed(
              got[c.ch][k].tap_q[0]
          )
      );
    end
    for (int p = 0; p < NP; p++)
    for (longint unsigned e = enable_edge[p]; e < fed_edge[p]; e++)
    $fwrite(
        fd,
        "sample %0d %0d %0.17g %0d %0d\n",
        p,
        e - enable_edge[p],
        smp_log[p][e].t * 1.0e-9,
        smp_log[p][e].i,
        smp_log[p][e].q
    );
    $fclose(fd);
    note($sformatf(
         "%0d checkpoints of the live frequencies, %0d dump records checked",
         checkpoints,
         ring_records
         ));
    if (case_name != "reset" && $system({"python3 dv/top/notch/notch_ref.py ", path}) != 0)
      fail("the double-precision reference failed or could not run");
    finish_test();
  end
endmodule
