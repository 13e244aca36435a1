// Dump path held off at the AXI write channel: records dropped, tracking kept, no engine stalls
module tb_top_engine_stalls;
  `include "grd_top_harness.svh"
  `include "grd_e2e.svh"

  localparam bit [15:0] REG_ENGINE_STALLS = 16'h0020;
  localparam int LEN = 256;
  localparam int HOLDS = 3;
  localparam int HOLD_CYCLES[HOLDS] = '{20000, 35000, 25000};

  bit consuming = 1;

  task automatic read_dumps(output longint unsigned per_ch[NC], output longint unsigned total);
    bit [31:0] value;
    total = 0;
    for (int ch = 0; ch < NC; ch++) begin
      rd(ch_reg(ch, REG_CH_DUMPS), value);
      per_ch[ch] = value;
      total += value;
    end
  endtask

  task automatic check_running(string what);
    bit [31:0] value;
    for (int ch = 0; ch < NC; ch++) begin
      rd(ch_reg(ch, REG_CH_STATE), value);
      check(value[0] == 1 && value[10] == 0, $sformatf("%s: channel %0d CH_STATE 0x%h", what, ch, value));
    end
    rd(REG_IRQ_STATUS, value);
    check(!value[IRQ_OVERRUN], {what, ": IRQ_OVERRUN set"});
  endtask

  // One hold of the write channel. The loop engine must go on returning updates, so every
  // channel keeps dumping (a hold spans at least three epochs of each), the records that find
  // the record FIFO full are dropped and counted, and the engine never stalls: it dumps at most
  // once per pass of 64 cycles, and the loop engine takes a dump every 16 cycles.
  task automatic hold(int length, output int unsigned dropped);
    longint unsigned first[NC];
    longint unsigned last[NC];
    longint unsigned total_before;
    longint unsigned total_after;
    bit [31:0] stalls_before;
    bit [31:0] stalls_after;
    bit [31:0] drops_before;
    bit [31:0] drops_after;

    rd(REG_ENGINE_STALLS, stalls_before);
    rd(ring_reg(RING_DUMP, REG_RING_DROPS), drops_before);
    read_dumps(first, total_before);
    mem_stall = 1;
    repeat (length) @(posedge clk);
    read_dumps(last, total_after);
    rd(ring_reg(RING_DUMP, REG_RING_DROPS), drops_after);
    rd(REG_ENGINE_STALLS, stalls_after);
    mem_stall = 0;

    dropped = drops_after - drops_before;
    for (int ch = 0; ch < NC; ch++)
      check(last[ch] >= first[ch] + 2, $sformatf(
            "channel %0d dumped %0d times in a hold of %0d cycles: its updates did not return",
            ch, last[ch] - first[ch], length));
    check(dropped > 0, $sformatf("no record dropped in a hold of %0d cycles with %0d dumps", length,
                                 total_after - total_before));
    check(dropped <= total_after - total_before, $sformatf(
          "%0d records dropped in a hold with %0d dumps", dropped, total_after - total_before));
    check(stalls_after == stalls_before, $sformatf(
          "ENGINE_STALLS grew by %0d in a hold of the write channel", stalls_after - stalls_before));
    check_running("hold");
    note($sformatf("hold of %0d cycles: %0d dumps, %0d records dropped", length,
                   total_after - total_before, dropped));
  endtask

  initial begin
    longint unsigned now;
    longint unsigned stop_now;
    longint unsigned w_end[NP];
    longint unsigned dumps[NC];
    longint unsigned dumps_total;
    bit [31:0] stalls_start;
    bit [31:0] value;
    bit [31:0] drops;
    int unsigned dropped[HOLDS];
    int unsigned missing;
    int unsigned matched;
    grd_cmd_words_t words;

    watchdog_cycles = 1_500_000;
    #1;
    e2e_init(0);
    anchor_ports();

    // Short integrations on every channel: each dumps every 522 samples or so
    read_tb_now(now);
    for (int ch = 0; ch < NC; ch++) begin
      longint unsigned target;
      cfgs[ch] = default_cfg(ch % NP, 0, LEN);
      cfgs[ch].shift = test_rng.range(0, 3);
      write_shadow(ch, cfgs[ch]);
      cmds.shadow[ch] = to_shadow(cfgs[ch]);
      target = ((now + 1500) & ~64'd3) + 4 * 64'(test_rng.range(0, 200));
      words = make_cmd(OP_START, ch, target, 48'(test_rng.range(-40000000, 40000000)),
                       rate_word(0.49 - 0.001 * test_rng.range(0, 20)), 0, 48'(test_rng.next64()),
                       {16'(test_rng.range(0, LEN - 1)), 48'(test_rng.next64())}, 0);
      send(words, $sformatf("START channel %0d", ch));
      cmds.running[ch] = 1;
    end

    fork
      while (consuming) begin
        repeat (3000) @(posedge clk);
        if (consuming) ring_consume();
      end
    join_none
    wait_samples(0, 2500);
    rd(REG_ENGINE_STALLS, stalls_start);

    // A write channel that is always ready drops nothing
    mem_ready_pct = 100;
    rd(ring_reg(RING_DUMP, REG_RING_DROPS), value);
    repeat (12000) @(posedge clk);
    rd(ring_reg(RING_DUMP, REG_RING_DROPS), drops);
    check(drops == value, $sformatf("%0d records dropped with the memory always ready", drops - value));

    // Holds of the write channel
    mem_ready_pct = 70;
    for (int k = 0; k < HOLDS; k++) begin
      hold(HOLD_CYCLES[k], dropped[k]);
      repeat (8000) @(posedge clk);
    end
    check(dropped[1] > dropped[0], "the longer hold dropped no more records than the shorter");
    rd(REG_ENGINE_STALLS, value);
    check(value == stalls_start, $sformatf("ENGINE_STALLS grew by %0d after the START passes",
                                           value - stalls_start));
    note($sformatf("ENGINE_STALLS %0d after the START passes and at the end", value));

    // Small build: the counters of absent engines are unmapped and read 0
    for (int e = 1; e < MAX_ENGINES; e++)
    rd_expect(REG_ENGINE_STALLS + 16'(4 * e), 0, $sformatf("ENGINE_STALLS %0d", e));

    // Stop every channel and let the ring drain: each dump was written or dropped
    read_tb_now(stop_now);
    for (int ch = 0; ch < NC; ch++) begin
      send(make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0), $sformatf("STOP channel %0d", ch));
      cmds.running[ch] = 0;
    end
    repeat (20000) @(posedge clk);
    consuming = 0;
    ring_consume();
    read_dumps(dumps, dumps_total);
    rd(ring_reg(RING_DUMP, REG_RING_DROPS), drops);
    check(dumps_total == 64'(ring_records) + 64'(drops), $sformatf(
          "%0d dumps taken, %0d records in the ring and %0d dropped", dumps_total, ring_records, drops));

    // Every record against the model by its index. Records are dropped only during the holds,
    // so the dumps missing before the STOPs are exactly the dropped ones.
    run_models(w_end);
    missing = 0;
    matched = 0;
    for (int ch = 0; ch < NC; ch++) begin
      int k;
      k = 0;
      foreach (runners[ch].dumps[m]) begin
        grd_dump_rec expected;
        string difference;
        if (k < got[ch].size() && got[ch][k].index == runners[ch].dumps[m].index) begin
          expected = new();
          expected.from_rec(runners[ch].record(m));
          difference = got[ch][k].diff(expected);
          if (difference != "") fail($sformatf("channel %0d record at %0d (got/expected):%s", ch,
                                               got[ch][k].index, difference));
          matched++;
          k++;
        end else if (runners[ch].dumps[m].index + 512 < stop_now) begin
          missing++;
        end
      end
      check(k == got[ch].size(), $sformatf("channel %0d: record at %0d is not in the model", ch,
                                           (k < got[ch].size()) ? got[ch][k].index : 0));
    end
    check(missing == drops, $sformatf("%0d dumps before the STOPs missing, %0d dropped", missing, drops));
    check(matched > 100, "testbench: too few records checked");
    note($sformatf("%0d records checked against the model, %0d dumps taken, %0d dropped, %0d missing before the STOPs",
                   matched, dumps_total, drops, missing));
    finish_test();
  end
endmodule
