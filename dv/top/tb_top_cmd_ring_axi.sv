// Command ring on a slow or failing read channel, and reads and writes that never wait for each other
module tb_top_cmd_ring_axi;
  `include "grd_top_harness.svh"
  `include "host/grd_host_rings.svh"
  `include "host/grd_host_checks.svh"

  localparam bit [31:0] CMD_BASE = 32'h4001_0000;
  localparam bit [31:0] DUMP_BASE = 32'h8000_0000;
  localparam int        FIRST_IDLE = 12;

  // Commands whose verdicts do not depend on when they are checked, on idle channels
  function automatic grd_cmd_words_t mixed_cmd(int kind);
    int ch;
    ch = FIRST_IDLE + test_rng.range(0, NC - FIRST_IDLE - 1);
    case (kind)
      0: return make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0);
      1: return make_cmd(OP_RATE, ch, al(now[0] + 9000), 0, 48'h100, 0, 0, 0, 0);
      2: return make_cmd(OP_NONE, ch, al(now[0] + 9000), 0, 48'h100, 0, 0, 0, 0);
      3: return make_cmd(OP_START, ch, al(now[ch % 2] + 9000) + 2, 0, 48'h100, 0, 0, 0, 0);
      default: return make_cmd(OP_START, ch, al(now[ch % 2] - 2000), 0, 48'h100, 0, 0, 0, 0);
    endcase
  endfunction

  // Put count commands in the ring with the model's verdicts, without kicking
  task automatic put_mixed(int count);
    refresh_now();
    for (int k = 0; k < count; k++) begin
      grd_cmd_words_t words;
      words = mixed_cmd(test_rng.range(0, 4));
      account(words, predict(words), 1);
      cring_put(words);
    end
  endtask

  // Verdicts of commands put but not yet checked, to be backed out of the model when the
  // ring stops before them
  grd_cmd_words_t pending[$];
  cmd_reject_e    pending_verdict[$];

  task automatic put_pending(int count);
    refresh_now();
    for (int k = 0; k < count; k++) begin
      grd_cmd_words_t words;
      words = mixed_cmd(k % 5);
      pending.push_back(words);
      pending_verdict.push_back(predict(words));
      cring_put(words);
    end
  endtask

  function automatic void account_pending(int count);
    for (int k = 0; k < count; k++) begin
      account(pending[0], pending_verdict[0], 1);
      void'(pending.pop_front());
      void'(pending_verdict.pop_front());
    end
  endfunction

  task automatic wait_ring_stopped(int max_cycles, string what);
    bit [31:0] value;
    longint unsigned limit;
    limit = cycle + longint'(max_cycles);
    do begin
      rd(ring_reg(RING_CMD, REG_RING_CTRL), value);
      if (cycle > limit) begin
        fail($sformatf("%s: command ring still enabled after %0d cycles", what, max_cycles));
        return;
      end
    end while (value[0]);
  endtask

  // An error response on one beat of one burst stops the ring at that command
  task automatic error_case(int ahead, int behind, bit [1:0] resp, int beat, string what,
                            bit [1:0] refetch_resp = AXI_RESP_OKAY);
    longint unsigned rptr0;
    longint unsigned fail_offset;
    int unsigned burst;
    int ar_at_stop;
    bit [31:0] value;
    cring_read_rptr(rptr0);
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_AXI_ERROR);
    burst = mem_ar_count + ahead;
    mem_r_err_burst[burst] = resp;
    mem_r_err_beat[burst] = beat;
    put_pending(ahead + 1 + behind);
    cring_kick();
    wait_ring_stopped(20_000, what);
    fail_offset = (rptr0 + 64 * ahead) & (cring_size() - 1);
    repeat (2000) @(posedge clk);
    ar_at_stop = mem_ar_log.size();
    account_pending(ahead);
    rd_expect(ring_reg(RING_CMD, REG_RING_RPTR), 32'(fail_offset), {what, ": RPTR at the failing command"});
    // The reader has settled by now, so IDLE is set
    rd_expect(ring_reg(RING_CMD, REG_RING_STATUS), 32'h11 | (32'(resp) << 2), {what, ": RING_STATUS"});
    rd_expect(ring_reg(RING_CMD, REG_RING_CTRL), 32'(cring_log2_written) << 8, {what, ": RING_CTRL after the error"});
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_AXI_ERROR] && irq === 1'b1, $sformatf("%s: IRQ_STATUS 0x%h, o_irq %b", what, value, irq));
    check_counts({what, ", stopped"});
    repeat (3000) @(posedge clk);
    check(mem_ar_log.size() == ar_at_stop, {what, ": read bursts after the ring stopped"});

    // An error on the refetch stops the ring at the same command again
    if (refetch_resp != AXI_RESP_OKAY) begin
      mem_r_err_burst[mem_ar_count] = refetch_resp;
      mem_r_err_beat[mem_ar_count] = 0;
      cring_enable(1);
      wait_ring_stopped(20_000, {what, ", refetch"});
      repeat (2000) @(posedge clk);
      ar_at_stop = mem_ar_log.size();
      rd_expect(ring_reg(RING_CMD, REG_RING_RPTR), 32'(fail_offset), {what, ": RPTR after the refetch error"});
      rd_expect(ring_reg(RING_CMD, REG_RING_STATUS), 32'h11 | (32'(refetch_resp) << 2),
                {what, ": RING_STATUS after the refetch error"});
      check_counts({what, ", stopped again"});
    end

    // Enabling again clears ERROR and fetches from the failing command
    cring_enable(1);
    rd(ring_reg(RING_CMD, REG_RING_STATUS), value);
    check(value[0] == 0, $sformatf("%s: ERROR still set after enabling, status 0x%h", what, value));
    account_pending(1 + behind);
    cring_wait(cring_wptr, 40_000, {what, ", resumed"});
    check(mem_ar_log.size() > ar_at_stop && mem_ar_log[ar_at_stop].addr == cring_base + 32'(fail_offset),
          {what, ": fetch did not resume at the failing command"});
    check_counts({what, ", resumed"});
  endtask

  initial begin
    grd_tb_cfg_t c;
    bit [31:0] value;
    bit [31:0] wptr0;
    bit [31:0] wptr1;
    int first;
    longint unsigned start_offset;
    grd_cmd_counts_t counts0;
    grd_cmd_counts_t counts1;
    bit code[];

    watchdog_cycles = 1_500_000;
    cmds = new(NC);
    #1;
    bring_up();
    for (int p = 0; p < NP; p++) wait_port_up(p);
    wr(REG_IRQ_ENABLE, (32'(1) << IRQ_CMD_REJECT) | (32'(1) << IRQ_AXI_ERROR));
    code = new[256];
    foreach (code[k]) code[k] = test_rng.chance(50);
    load_code(0, code, null);
    for (int ch = 0; ch < NC; ch++) begin
      c = default_cfg(ch % 2, 0, 256);
      write_shadow(ch, c);
      cmds.shadow[ch] = to_shadow(c);
    end
    dring_setup(DUMP_BASE, 16);
    cring_setup(CMD_BASE, 13);
    wait_samples(0, 3000);

    // Software frees the dump ring now and then without reading it
    fork
      forever begin
        repeat (6000) @(posedge clk);
        rd(ring_reg(RING_DUMP, REG_RING_WPTR), value);
        wr(ring_reg(RING_DUMP, REG_RING_RPTR), value);
      end
    join_none

    // Four channels dumping every 640 samples keep the write channels busy
    refresh_now();
    for (int ch = 0; ch < 4; ch++)
      ring_one(make_cmd(OP_START, ch, al(now[ch % 2] + 1500), 48'h0000_4000_0000, 48'h6666_6666_6666, 0, 0, 0, 0),
               $sformatf("START of channel %0d", ch));

    // Sparse ready and valid on the read channel
    note("read backpressure");
    mem_r_ready_pct = 12;
    for (int batch = 0; batch < 3; batch++) begin
      first = mem_ar_log.size();
      cring_read_rptr(start_offset);
      put_mixed(50);
      cring_kick();
      cring_wait(cring_wptr, 60_000, $sformatf("backpressure batch %0d", batch));
      check(mem_ar_log.size() == first + 50, $sformatf("backpressure batch %0d: %0d bursts for 50 commands", batch,
                                                       mem_ar_log.size() - first));
      check_counts($sformatf("backpressure batch %0d", batch));
    end

    // Long latency: the reader keeps several bursts in flight, never more than four
    note("long read latency");
    mem_r_ready_pct = 100;
    mem_r_lat_min = 400;
    mem_r_lat_max = 900;
    mem_ar_max_outstanding = 0;
    put_mixed(40);
    cring_kick();
    cring_wait(cring_wptr, 200_000, "long latency");
    check_counts("long latency");
    check(mem_ar_max_outstanding <= 4 && mem_ar_max_outstanding >= 1,
          $sformatf("%0d read bursts outstanding", mem_ar_max_outstanding));
    note($sformatf("at most %0d read bursts outstanding at long latency", mem_ar_max_outstanding));

    // A stalled read channel holds no dump record back
    note("read channel stalled, records still written");
    mem_r_lat_min = 2;
    mem_r_lat_max = 16;
    mem_r_ready_pct = 70;
    mem_r_stall = 1;
    put_mixed(10);
    cring_kick();
    rd(ring_reg(RING_DUMP, REG_RING_WPTR), wptr0);
    repeat (30_000) @(posedge clk);
    rd(ring_reg(RING_DUMP, REG_RING_WPTR), wptr1);
    check(wptr1 != wptr0, "no dump record written while the read channel was stalled");
    read_cmd_counts(counts0);
    mem_r_stall = 0;
    cring_wait(cring_wptr, 20_000, "after the read stall");
    check_counts("after the read stall");

    // A stalled write channel holds no command back
    note("write channels stalled, commands still checked");
    mem_stall = 1;
    read_cmd_counts(counts0);
    put_mixed(20);
    cring_kick();
    cring_wait(cring_wptr, 6000, "write channels stalled");
    check_counts("write channels stalled");
    mem_stall = 0;

    // Error responses: SLVERR in mid-burst, DECERR on the first and on the last beat with
    // bursts in flight behind them, and a second error on the refetch
    note("error responses");
    error_case(5, 6, AXI_RESP_SLVERR, 2, "SLVERR on beat 2");
    mem_r_lat_min = 150;
    mem_r_lat_max = 300;
    mem_r_ready_pct = 100;
    error_case(2, 7, AXI_RESP_DECERR, 0, "DECERR on beat 0 with bursts in flight");
    error_case(0, 3, AXI_RESP_SLVERR, 3, "SLVERR on the last beat of the first burst");
    error_case(1, 2, AXI_RESP_SLVERR, 1, "SLVERR followed by DECERR on the refetch", AXI_RESP_DECERR);

    // Clearing ENABLE with bursts in flight discards their data; enabling fetches them again
    note("disable in mid-fetch");
    mem_r_lat_min = 1500;
    mem_r_lat_max = 1500;
    cring_read_rptr(start_offset);
    read_cmd_counts(counts0);
    first = mem_ar_log.size();
    put_pending(6);
    cring_kick();
    repeat (300) @(posedge clk);
    check(mem_ar_log.size() > first, "testbench: no burst in flight at the disable");
    cring_enable(0);
    repeat (4000) @(posedge clk);
    read_cmd_counts(counts1);
    check(counts1.accepted == counts0.accepted && counts1.rej[1] + counts1.rej[2] + counts1.rej[4] + counts1.rej[6] ==
          counts0.rej[1] + counts0.rej[2] + counts0.rej[4] + counts0.rej[6], "a command was checked after the disable");
    rd_expect(ring_reg(RING_CMD, REG_RING_RPTR), 32'(start_offset), "RPTR after the disable");
    rd_expect(ring_reg(RING_CMD, REG_RING_STATUS), 0, "RING_STATUS after the disable", 32'h3);
    first = mem_ar_log.size();
    mem_r_lat_min = 2;
    mem_r_lat_max = 16;
    cring_enable(1);
    account_pending(6);
    cring_wait(cring_wptr, 20_000, "enabled after the disable");
    check(mem_ar_log.size() == first + 6 && mem_ar_log[first].addr == cring_base + 32'(start_offset),
          "refetch after the disable does not start at RPTR");
    check_counts("enabled after the disable");

    // Targets with bit 63 set lie in the far future on every port. Their low bits are put
    // below the write index, so a target that lost bit 63 would be late.
    note("targets with bit 63 set");
    begin
      localparam longint unsigned FAR = 64'h8000_0000_0000_0000;
      int ch;
      ch = FIRST_IDLE;
      refresh_now();
      ring_one(make_cmd(OP_START, ch, FAR | al(now[ch % 2] - 2000), 0, 48'h100, 0, 0, 0, 0),
               "ring START with target bit 63 set");
      ring_one(make_cmd(OP_RATE, ch, FAR | al(now[ch % 2] - 3000), 0, 48'h100, 0, 0, 0, 0),
               "ring RATE behind the far START");
      ring_one(make_cmd(OP_RATE, ch, FAR | (64'd1 << 62) | al(now[ch % 2] - 3000), 0, 48'h100, 0, 0, 0, 0),
               "ring RATE after the far START");
      wait_samples(ch % 2, 3000);
      rd(ch_reg(ch, REG_CH_STATE), value);
      check(value[0] == 0 && value[9:8] == 2,
            $sformatf("CH_STATE 0x%h with a far START and RATE queued, expected not running and 2 queued", value));
      ring_one(make_cmd(OP_STOP, ch, 0, 0, 0, 0, 0, 0, 0), "ring STOP of the far START");
      cmds.running[ch] = 0;
      rd(ch_reg(ch, REG_CH_STATE), value);
      check(value[0] == 0 && value[9:8] == 0,
            $sformatf("CH_STATE 0x%h after the STOP, expected an empty queue", value));
    end

    check(mem_ar_max_outstanding <= 4, $sformatf("%0d read bursts outstanding", mem_ar_max_outstanding));
    rd(ring_reg(RING_DUMP, REG_RING_STATUS), value);
    check(value[0] == 0, "dump ring error");
    note($sformatf("%0d ring commands checked, %0d rejected, %0d read bursts", ring_commands, ring_rejects,
                   mem_ar_log.size()));
    finish_test();
  end
endmodule
