// Requantization clamps after DC removal, with and without blanking, checked through a channel's dumps
module tb_top_smp_dc;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam int CH = 8;
  localparam int P = 0;

  // Port 0 codes: runs at opposite ends for I and Q, swapped at the end of each run
  bit pattern_on = 0;
  bit pattern_wide = 0;
  int run_min = 40;
  int run_max = 300;

  initial begin : extremes
    longint unsigned seen;
    int left;
    bit high_i;
    seen = 0;
    left = 0;
    high_i = 0;
    forever begin
      wait (smp_edges[P] != seen);
      seen = smp_edges[P];
      if (pattern_on) begin
        if (left == 0) begin
          high_i = !high_i;
          left = test_rng.range(run_min, run_max);
          // Some runs stop short of the ends, so y lands near the clamp points
          if (pattern_wide && test_rng.chance(30)) begin
            gen.fixed_i[P] = high_i ? 4'(test_rng.range(11, 15)) : 4'(test_rng.range(0, 4));
            gen.fixed_q[P] = high_i ? 4'(test_rng.range(0, 4)) : 4'(test_rng.range(11, 15));
          end else begin
            gen.fixed_i[P] = high_i ? 4'd15 : 4'd0;
            gen.fixed_q[P] = high_i ? 4'd0 : 4'd15;
          end
        end
        left--;
      end
    end
  end

  // Own reading of the DC, blanking and requantization rules, run beside the model
  bit          ref_dc_en = 0;
  int unsigned ref_shift = 0;
  bit          ref_blank_en = 0;
  int unsigned ref_thr = 0;
  int          ref_dc[2] = '{0, 0};
  int unsigned clamp_low = 0;
  int unsigned clamp_high = 0;
  int unsigned clamp_low_blank_on = 0;
  int unsigned clamp_high_blank_on = 0;
  int unsigned blanked = 0;

  function automatic bit [3:0] spec_code(int y);
    int q;
    q = y + 16384;
    // floor division by 2048, written out for negative values
    q = (q >= 0) ? q / 2048 : -((-q + 2047) / 2048);
    if (q < 0) return 4'd0;
    if (q > 15) return 4'd15;
    return 4'(q);
  endfunction

  task automatic feed_checked(longint unsigned last);
    for (longint unsigned e = fed_edge[P]; e < last; e++) begin
      smp_t got_model;
      int   y[2];
      bit   erase;
      bit [3:0] code[2];
      if (smp_log[P][e].in_reset) continue;
      got_model = fe.ports[P].ingest(smp_log[P][e].i, smp_log[P][e].q);
      code[0] = smp_log[P][e].i;
      code[1] = smp_log[P][e].q;
      for (int k = 0; k < 2; k++) begin
        int x;
        int step;
        x = 2 * int'(code[k]) - 15;
        if (ref_dc_en) begin
          y[k] = 1024 * x - ref_dc[k];
          step = (y[k] >= 0) ? (y[k] >> ref_shift) : -((-y[k] + (1 << ref_shift) - 1) >> ref_shift);
          ref_dc[k] = int'($signed(16'(ref_dc[k] + step)));
        end else begin
          y[k] = 1024 * x;
        end
      end
      erase = ref_blank_en && ((y[0] < 0 ? -y[0] : y[0]) >= int'(ref_thr) ||
                               (y[1] < 0 ? -y[1] : y[1]) >= int'(ref_thr));
      if (erase) begin
        blanked++;
        check(got_model.erased == 1'b1, $sformatf("model: edge %0d not erased, y %0d,%0d", e, y[0], y[1]));
        continue;
      end
      for (int k = 0; k < 2; k++) begin
        if (y[k] < -16384) begin
          clamp_low++;
          if (ref_blank_en) clamp_low_blank_on++;
        end
        if (y[k] >= 16384) begin
          clamp_high++;
          if (ref_blank_en) clamp_high_blank_on++;
        end
      end
      check(got_model.erased == 1'b0 && got_model.i == spec_code(y[0]) && got_model.q == spec_code(y[1]),
            $sformatf("model: edge %0d y %0d,%0d gives %0d,%0d (erased %0d), the rule %0d,%0d", e, y[0], y[1],
                      got_model.i, got_model.q, got_model.erased, spec_code(y[0]), spec_code(y[1])));
    end
    if (last > fed_edge[P]) fed_edge[P] = last;
  endtask

  task automatic check_port(string what);
    grd_port_model m;
    m = fe.ports[P];
    rd_expect(port_reg(P, REG_DC_EST), m.dc_est(), {what, ": DC_EST"});
    rd_expect(port_reg(P, REG_DC_EST), {16'(ref_dc[1]), 16'(ref_dc[0])}, {what, ": DC_EST against the rule"});
    rd_expect(port_reg(P, REG_BLANK_COUNT), m.blank_count, {what, ": BLANK_COUNT"});
    rd_expect(port_reg(P, REG_HIST_SEQ), m.hist_seq, {what, ": HIST_SEQ"});
    for (int k = 0; k < HIST_BINS; k++)
      rd_expect(port_reg(P, REG_HIST_BIN + 16'(4 * k)), m.hist_bank[k], $sformatf("%s: bin %0d", what, k));
  endtask

  // Held: the port's samples so far go through the model, the registers are compared and the
  // new settings are written
  task automatic settings(bit dc_en, int unsigned shift, bit blank_en, int unsigned thr, string what);
    bit [31:0] ctrl;
    smp_pause();
    feed_checked(smp_edges[P]);
    check_port({"before ", what});
    ctrl = 32'(dc_en) | (32'(shift) << 4) | (32'(blank_en) << 8);
    wr(port_reg(P, REG_BLANK_THR), thr);
    wr(port_reg(P, REG_PORT_CTRL), ctrl);
    fe.ports[P].set_port_ctrl(ctrl);
    fe.ports[P].blank_thr = thr;
    ref_dc_en = dc_en;
    ref_shift = shift;
    ref_blank_en = blank_en;
    ref_thr = thr;
    if (!dc_en) ref_dc = '{0, 0};
    note($sformatf("%s: DC_EN %0d DC_SHIFT %0d BLANK_EN %0d BLANK_THR %0d", what, dc_en, shift, blank_en, thr));
    smp_resume();
  endtask

  initial begin
    longint unsigned now;
    longint unsigned w[NP];
    longint unsigned w_end;
    grd_cmd_words_t words;
    int shifts[4];

    watchdog_cycles = 1_500_000;
    shifts = '{1, 2, 3, 2};
    #1;
    gen.fixed_en[P] = 1;
    gen.fixed_i[P] = 4'd15;
    gen.fixed_q[P] = 4'd0;
    e2e_init(1);

    // Short code, fast code rate and SHIFT 0, so every sample moves the dumped taps
    cfgs[CH] = default_cfg(P, 0, 256);
    cfgs[CH].shift = 0;
    write_shadow(CH, cfgs[CH]);
    cmds.shadow[CH] = to_shadow(cfgs[CH]);
    sat_rho[0] = 0.49;

    // Anchor with DC removal on and a fast estimate
    smp_pause();
    wr(port_reg(P, REG_BLANK_THR), 0);
    wr(port_reg(P, REG_PORT_CTRL), 32'h21);
    wr(port_reg(P, REG_HIST_WINDOW), 256);
    read_write_indexes(32'h0, w);
    anchor_edge[P] = smp_edges[P];
    anchor_w[P] = w[P];
    fe.ports[P].come_up(w[P]);
    fe.ports[P].set_port_ctrl(32'h21);
    fe.ports[P].set_hist_window(256);
    fed_edge[P] = smp_edges[P];
    ref_dc_en = 1;
    ref_shift = 2;
    smp_resume();
    // The START block lies wholly after the anchor, so the model holds all of it
    words = start_words(CH, ((anchor_w[P] + 64 + 255) & ~64'd255) + 64, 0.0);
    send(words, "START");
    cmds.running[CH] = 1;

    // Long runs at one end, then the other: dc settles near one level and y overshoots past
    // the far clamp point at the jump
    run_min = 150;
    run_max = 400;
    pattern_on = 1;
    wait_samples(P, 3000);
    for (int k = 0; k < 4; k++) begin
      settings(1, shifts[k], 0, 0, $sformatf("no blanking, shift %0d", shifts[k]));
      wait_samples(P, 2000);
      ring_consume();
    end

    // Blanking catches the first samples after a jump, and the clamped ones behind them pass
    settings(1, 2, 1, 25000, "blanking at 25000");
    wait_samples(P, 2500);
    settings(1, 3, 1, 20000, "blanking at 20000");
    wait_samples(P, 2500);
    ring_consume();
    settings(1, 1, 1, 16384, "blanking at the clamp point");
    wait_samples(P, 1500);
    settings(1, 2, 1, 40000, "blanking above every level");
    wait_samples(P, 1500);
    ring_consume();

    // Runs of mixed lengths and codes near the ends, then DC removal off (identity on codes)
    run_min = 3;
    run_max = 200;
    pattern_wide = 1;
    settings(1, 1, 0, 0, "mixed runs, shift 1");
    wait_samples(P, 3000);
    settings(1, 4, 1, 28000, "mixed runs, shift 4, blanking");
    wait_samples(P, 3000);
    ring_consume();
    settings(0, 0, 0, 0, "DC removal off");
    wait_samples(P, 1500);

    // Last checks: registers, then every dump against the model
    settings(0, 0, 0, 0, "end");
    read_tb_now(now);
    repeat (3000) @(posedge clk);
    ring_consume();
    smp_pause();
    feed_checked(smp_edges[P]);
    smp_resume();
    w_end = fe.ports[P].w;
    runners[CH].run(fe.ports, (w_end >> 8) - 1);
    compare_channel(CH, 256 * ((now >> 8) - 3));
    check_invariants(CH);
    for (int ch = 0; ch < NC; ch++) if (ch != CH) check(got[ch].size() == 0, $sformatf("records for idle channel %0d", ch));

    // The case must have been exercised at both ends, with blanking on and off
    note($sformatf("%0d dump records, %0d model dumps; clamped to 0: %0d (%0d with blanking), to 15: %0d (%0d with blanking), blanked %0d",
                   got[CH].size(), runners[CH].dumps.size(), clamp_low, clamp_low_blank_on, clamp_high,
                   clamp_high_blank_on, blanked));
    check(got[CH].size() >= 40, "testbench: too few dump records");
    check(clamp_low - clamp_low_blank_on >= 20 && clamp_low_blank_on >= 20, "testbench: too few samples below the 0 clamp");
    check(clamp_high - clamp_high_blank_on >= 20 && clamp_high_blank_on >= 20, "testbench: too few samples above the 15 clamp");
    check(blanked >= 20, "testbench: too few blanked samples");
    finish_test();
  end
endmodule
