// Command ring: reject reasons, counters, wrap, pointers and the order against the register path
module tb_top_cmd_ring;
  `include "grd_top_harness.svh"
  `include "host/grd_host_rings.svh"
  `include "host/grd_host_checks.svh"

  localparam bit [31:0] CMD_BASE = 32'h4000_3000;
  localparam bit [47:0] CODE_RATE = 48'h4000_0000_0000;

  function automatic grd_cmd_words_t start_cmd(int ch, longint unsigned target);
    return make_cmd(OP_START, ch, target, 48'h0001_0000_0000, CODE_RATE, 0, 48'h1234_5678_9ABC,
                    {16'd17, 48'h8000_0000_0000}, 0);
  endfunction

  function automatic grd_cmd_words_t rate_cmd(int ch, longint unsigned target, bit [3:0] flags = 0,
                                              bit [63:0] code_step = 0);
    return make_cmd(OP_RATE, ch, target, 48'h0000_8000_0000, CODE_RATE + 48'h100, 0, 0, code_step, 0,
                    flags);
  endfunction

  task automatic wait_running(int ch);
    bit [31:0] value;
    longint unsigned limit;
    limit = cycle + 200_000;
    do begin
      rd(ch_reg(ch, REG_CH_STATE), value);
      if (cycle > limit) begin
        fail($sformatf("channel %0d not running", ch));
        return;
      end
      repeat (64) @(posedge clk);
    end while (!value[0]);
  endtask

  // Read bursts since entry first, in order, one per command from the expected offsets
  function automatic void check_fetch_order(int first, longint unsigned start_offset, int count, string what);
    check(mem_ar_log.size() == first + count,
          $sformatf("%s: %0d read bursts for %0d commands", what, mem_ar_log.size() - first, count));
    for (int k = 0; k < count && first + k < mem_ar_log.size(); k++) begin
      bit [31:0] expected;
      expected = cring_base + 32'((start_offset + 64 * k) & (cring_size() - 1));
      if (mem_ar_log[first+k].addr != expected) begin
        fail($sformatf("%s: burst %0d at 0x%08h, expected 0x%08h", what, k, mem_ar_log[first+k].addr, expected));
        break;
      end
    end
  endfunction

  initial begin
    grd_cmd_words_t words;
    grd_tb_cfg_t c;
    bit [31:0] value;
    bit [1:0] resp;
    longint unsigned t1;
    longint unsigned rptr;
    int first;
    longint unsigned start_offset;
    int batch_running[8];
    int batch_stopped[4];
    bit code[];

    watchdog_cycles = 900_000;
    cmds = new(NC);
    #1;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_CMD_REJECT) | (32'(1) << IRQ_AXI_ERROR));
    code = new[1023];
    foreach (code[k]) code[k] = test_rng.chance(50);
    load_code(0, code, null);
    for (int ch = 0; ch < NC; ch++) begin
      c = default_cfg(ch % 2, 0, 1023);
      write_shadow(ch, c);
      cmds.shadow[ch] = to_shadow(c);
    end
    cring_setup(CMD_BASE, 12);
    rd_expect(ring_reg(RING_CMD, REG_RING_RPTR), 0, "RPTR after CLEAR");
    // Late targets need some history on the ports
    wait_samples(0, 3000);
    rd_expect(ring_reg(RING_CMD, REG_RING_STATUS), 32'h10, "command ring status after setup");
    refresh_now();

    // A register reject sets CMD_LAST, which ring commands must leave alone
    cmd_last = 0;
    reg_issue(rate_cmd(9, now[1] + 4000), "register RATE on stopped channel 9");
    check_counts("after the register reject");

    // Malformed from the ring
    note("reject reasons from the ring");
    words = start_cmd(0, now[0] + 6000);
    words[0][3:0] = 4'd0;
    ring_one(words, "ring opcode 0");
    words[0][3:0] = 4'd7;
    ring_one(words, "ring opcode 7");
    ring_one(start_cmd(NC, now[0] + 6000), "ring START for channel 24");
    words = start_cmd(0, now[0] + 6000);
    {words[7], words[6]} = 64'h8000_0000_0000;
    ring_one(words, "ring START with code rate 2^47");
    c = default_cfg(0, 0, 1023);
    c.int_epochs = 0;
    write_shadow(3, c);
    cmds.shadow[3] = to_shadow(c);
    ring_one(start_cmd(3, now[0] + 6000), "ring START with INT_EPOCHS 0");
    c.int_epochs = 1;
    write_shadow(3, c);
    cmds.shadow[3] = to_shadow(c);
    ring_one(rate_cmd(1, now[1] + 6000, 4'b0010, 64'h0002_0000_0000_0001), "ring RATE with a code step over two chips");

    // Arrival checks
    refresh_now();
    ring_one(start_cmd(1, al(now[1] + 6000) + 2), "ring START misaligned");
    ring_one(rate_cmd(2, al(now[0] + 6000)), "ring RATE on stopped channel 2");
    ring_one(start_cmd(1, al(now[1] - 800)), "ring START late");
    t1 = ((now[1] + 9000) & ~64'hFF) + 64;
    ring_one(start_cmd(1, t1), "ring START of channel 1");
    ring_one(start_cmd(1, t1 + 8), "ring START in the block of the queued one");
    ring_one(rate_cmd(1, t1 + 300), "ring RATE behind the queued START");
    ring_one(rate_cmd(1, t1 + 600), "ring RATE on a full queue");
    ring_one(make_cmd(OP_STOP, 3, 0, 0, 0, 0, 0, 0, 0), "ring STOP of a stopped channel");
    ring_one(start_cmd(2, al(now[0] - 4)), "ring START four samples late");

    // Channel 1 runs through its two queued commands
    wait_running(1);
    while (now[1] < t1 + 700) refresh_now();
    cmds.applied(1, t1);
    cmds.applied(1, t1 + 300);
    rd(ch_reg(1, REG_CH_STATE), value);
    check(value[0] && value[9:8] == 0, $sformatf("channel 1 CH_STATE 0x%h after its commands", value));
    refresh_now();
    ring_one(rate_cmd(1, al(now[1] - 256)), "ring RATE late on a running channel");
    ring_one(rate_cmd(1, t1 + 256), "ring RATE late and behind the applied one");
    ring_one(rate_cmd(1, al(now[1] + 3000)), "ring RATE on a running channel");
    rd(ch_reg(1, REG_CH_STATE), value);
    check(value[9:8] == 1, $sformatf("channel 1 queued commands %0d, expected 1", value[9:8]));

    // Batches of mixed commands that wrap the 64-slot ring. Targets are far enough from the
    // write index that the verdicts do not depend on when the reader fetches.
    note("batches of mixed commands across the ring end");
    batch_running = '{4, 5, 6, 7, 8, 10, 11, 13};
    batch_stopped = '{14, 15, 16, 17};
    refresh_now();
    foreach (batch_running[k]) ring_one(start_cmd(batch_running[k], al(now[batch_running[k] % 2] + 3000 + 256 * k)),
                                        $sformatf("ring START of channel %0d", batch_running[k]));
    foreach (batch_running[k]) begin
      wait_running(batch_running[k]);
      cmds.applied(batch_running[k], cmds.queue[batch_running[k]].size() ? cmds.queue[batch_running[k]][0] : 0);
    end
    for (int batch = 0; batch < 4; batch++) begin
      int count;
      count = 30 + test_rng.range(0, 25);
      refresh_now();
      first = mem_ar_log.size();
      cring_read_rptr(start_offset);
      for (int k = 0; k < count; k++) begin
        int ch;
        int kind;
        longint unsigned base;
        cmd_reject_e expected;
        ch = batch_running[test_rng.range(0, 7)];
        base = al(now[ch % 2] + 200_000 + 512 * longint'(batch * 64 + k));
        kind = test_rng.range(0, 9);
        case (kind)
          0: words = rate_cmd(ch, base + 2);
          1: words = rate_cmd(ch, al(now[ch % 2] - 64 - 4 * test_rng.range(0, 200)));
          2: words = rate_cmd(batch_stopped[test_rng.range(0, 3)], base);
          3: begin
            words = rate_cmd(ch, base);
            words[0][14:8] = 7'(NC + test_rng.range(0, 100));
          end
          4: words = make_cmd(OP_STOP, batch_stopped[test_rng.range(0, 3)], 0, 0, 0, 0, 0, 0, 0);
          5: words = rate_cmd(ch, (cmds.newest_valid[ch] ? 256 * cmds.newest_block[ch] : base) + 4 * test_rng.range(0, 63));
          default: words = rate_cmd(ch, base);
        endcase
        expected = predict(words);
        account(words, expected, 1);
        cring_put(words);
      end
      cring_kick();
      cring_wait(cring_wptr, 40_000, $sformatf("batch %0d", batch));
      check_counts($sformatf("batch %0d", batch));
      check_fetch_order(first, start_offset, count, $sformatf("batch %0d", batch));
    end
    note($sformatf("%0d ring commands, %0d rejected, ring written %0d times round", ring_commands, ring_rejects,
                   cring_written / 64));

    // WPTR bits below 6 are ignored
    refresh_now();
    first = mem_ar_log.size();
    words = rate_cmd(batch_stopped[0], al(now[0] + 5000));
    account(words, predict(words), 1);
    cring_put(words);
    cring_kick(6'h25);
    cring_wait(cring_wptr, 4000, "WPTR with low bits set");
    repeat (400) @(posedge clk);
    check(mem_ar_log.size() == first + 1, $sformatf("%0d read bursts for one command after a WPTR with low bits",
                                                    mem_ar_log.size() - first));
    check_counts("WPTR with low bits set");

    // Nothing is fetched while the ring is disabled; enabling fetches from RPTR
    note("disabled ring");
    cring_enable(0);
    refresh_now();
    first = mem_ar_log.size();
    cring_read_rptr(start_offset);
    for (int k = 0; k < 3; k++) begin
      words = rate_cmd(batch_stopped[1], al(now[0] + 5000 + 256 * k));
      account(words, predict(words), 1);
      cring_put(words);
    end
    cring_kick();
    repeat (3000) @(posedge clk);
    check(mem_ar_log.size() == first, "read bursts while the command ring is disabled");
    cring_read_rptr(rptr);
    check(rptr == start_offset, "RPTR moved while the command ring was disabled");
    cring_enable(1);
    cring_wait(cring_wptr, 4000, "after enabling");
    check_fetch_order(first, start_offset, 3, "after enabling");
    check_counts("after enabling");

    // CLEAR while disabled zeroes both pointers; SIZE_LOG2 below 12 acts as 12
    cring_enable(0);
    wr(ring_reg(RING_CMD, REG_RING_CTRL), (32'd3 << 8) | 32'h2);
    rd_expect(ring_reg(RING_CMD, REG_RING_RPTR), 0, "RPTR after CLEAR");
    rd_expect(ring_reg(RING_CMD, REG_RING_WPTR), 0, "WPTR after CLEAR");
    cring_setup(CMD_BASE, 3);
    rd_expect(ring_reg(RING_CMD, REG_RING_CTRL), (32'd3 << 8) | 32'h1, "RING_CTRL reads SIZE_LOG2 as written");
    for (int batch = 0; batch < 2; batch++) begin
      refresh_now();
      first = mem_ar_log.size();
      cring_read_rptr(start_offset);
      for (int k = 0; k < 40; k++) begin
        words = rate_cmd(batch_stopped[2], al(now[0] + 5000));
        account(words, predict(words), 1);
        cring_put(words);
      end
      cring_kick();
      cring_wait(cring_wptr, 40_000, $sformatf("small SIZE_LOG2 batch %0d", batch));
      check_fetch_order(first, start_offset, 40, $sformatf("small SIZE_LOG2 batch %0d", batch));
    end
    check_counts("small SIZE_LOG2");

    // Register path against the ring, one channel each trial: the ring START and the register
    // RATE meet at the checks with the register write moved across the ring's last beat. The
    // register RATE is accepted only when the START was checked first.
    note("register and ring commands for one channel");
    begin
      int trial_d[$];
      bit trial_ring_first[$];
      int ch;
      mem_r_ready_pct = 100;
      mem_r_lat_min = 2;
      mem_r_lat_max = 2;
      ch = 18;
      for (int offset = -10; offset <= 20; offset++) begin
        longint unsigned release_at;
        longint unsigned taken;
        longint unsigned target;
        grd_cmd_words_t rate_words;
        cmd_reject_e rate_verdict;
        refresh_now();
        target = (now[ch % 2] + 60_000) & ~64'd3;
        rate_words = rate_cmd(ch, target + 512);
        for (int k = 0; k < CMD_WORDS; k++) wr(REG_CMD_DATA + 16'(4 * k), rate_words[k]);
        mem_r_stall = 1;
        words = start_cmd(ch, target);
        cring_put(words);
        cring_kick();
        repeat (30) @(posedge clk);
        release_at = cycle + 20;
        fork
          begin
            while (cycle < release_at) @(posedge clk);
            mem_r_stall = 0;
          end
          issue_at(release_at + longint'(offset), taken, resp);
        join
        cring_wait(cring_wptr, 4000, "ring START against a register RATE");
        trial_d.push_back(int'(longint'(taken) - longint'(mem_r_last_cycle)));
        trial_ring_first.push_back(resp == AXI_RESP_OKAY);
        if (resp == AXI_RESP_OKAY) begin
          account(words, REJ_NONE, 1);
          rate_verdict = predict(rate_words);
        end else begin
          rate_verdict = predict(rate_words);
          account(words, REJ_NONE, 1);
        end
        account(rate_words, rate_verdict, 0);
        cmd_last = 32'(rate_verdict) | (32'(ch) << 8);
        check(resp == ((rate_verdict == REJ_NONE) ? AXI_RESP_OKAY : AXI_RESP_SLVERR) &&
              (rate_verdict == REJ_NONE || rate_verdict == REJ_STOPPED),
              $sformatf("register RATE answered %0d, verdict %s", resp, rate_verdict.name()));
        check_counts($sformatf("register against ring, offset %0d", offset));
        reg_issue(make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0), "STOP after the trial");
        cmds.running[ch] = 0;
        ch = (ch == 23) ? 18 : ch + 1;
      end
      mem_r_ready_pct = 70;
      mem_r_lat_min = 2;
      mem_r_lat_max = 16;
      begin
        int ring_first_count;
        int switch_d;
        string line;
        ring_first_count = 0;
        line = "";
        foreach (trial_d[k]) begin
          ring_first_count += trial_ring_first[k];
          line = {line, $sformatf(" %0d:%s", trial_d[k], trial_ring_first[k] ? "ring" : "reg")};
          foreach (trial_d[m])
            if (trial_d[m] > trial_d[k] && trial_ring_first[k] && !trial_ring_first[m])
              fail($sformatf("register write %0d cycles after the ring's last beat went first, at %0d the ring did",
                             trial_d[m], trial_d[k]));
        end
        note({"order by register write minus last ring beat:", line});
        check(ring_first_count != 0 && ring_first_count != trial_d.size(),
              "testbench: the sweep did not reach both orders");
      end
    end

    rd_expect(ring_reg(RING_CMD, REG_RING_STATUS), 32'h10, "command ring status at the end");
    check(mem_ar_max_outstanding <= 4, $sformatf("%0d read bursts outstanding", mem_ar_max_outstanding));
    note($sformatf("%0d ring commands checked, %0d rejected, at most %0d bursts outstanding", ring_commands,
                   ring_rejects, mem_ar_max_outstanding));
    finish_test();
  end
endmodule
