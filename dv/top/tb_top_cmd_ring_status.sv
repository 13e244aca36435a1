// Command ring status: IDLE while commands wait and after a stop, and a WPTR at or past the ring
// size, written through RING_WPTR or made so by a RING_CTRL write
module tb_top_cmd_ring_status;
  `include "grd_top_harness.svh"
  `include "host/grd_host_rings.svh"
  `include "host/grd_host_checks.svh"

  localparam bit [31:0] CMD_BASE = 32'h4000_8000;
  localparam bit [31:0] STATUS_ERROR = 32'h01;
  localparam bit [31:0] STATUS_IDLE = 32'h10;
  localparam bit [31:0] STATUS_WPTR_ERROR = 32'h20;

  int stopped_channel = 0;
  // The last error response, which RING_STATUS keeps until the next one
  bit [1:0] last_resp = AXI_RESP_OKAY;

  // A command with a known verdict: RATE for a channel that never runs
  function automatic grd_cmd_words_t rate_stopped();
    stopped_channel = (stopped_channel + 1) % NC;
    return make_cmd(OP_RATE, stopped_channel, al(now[0] + 100_000), 48'h0000_8000_0000, 48'h4000_0000_0000, 0, 0,
                    0, 0);
  endfunction

  function automatic bit [31:0] resp_bits(bit [1:0] resp);
    return 32'(resp) << 2;
  endfunction

  task automatic expect_status(bit [31:0] expected, string what);
    rd_expect(ring_reg(RING_CMD, REG_RING_STATUS), expected | resp_bits(last_resp), {what, ": RING_STATUS"}, 32'h3F);
  endtask

  // Poll RING_STATUS until IDLE; while the ring runs RPTR must then equal WPTR
  task automatic wait_idle(string what, output bit [31:0] status);
    longint unsigned limit;
    longint unsigned rptr;
    limit = cycle + 20_000;
    do begin
      repeat (8) @(posedge clk);
      rd(ring_reg(RING_CMD, REG_RING_STATUS), status);
      if (cycle > limit) begin
        fail($sformatf("%s: IDLE not set after 20,000 cycles (RING_STATUS 0x%h)", what, status));
        return;
      end
    end while (!status[4]);
    cring_read_rptr(rptr);
    if (!status[0]) begin
      bit [31:0] ctrl;
      rd(ring_reg(RING_CMD, REG_RING_CTRL), ctrl);
      if (ctrl[0])
        check(rptr == (cring_wptr & ~64'h3F), $sformatf("%s: IDLE with RPTR 0x%h and WPTR 0x%h", what, rptr,
                                                        cring_wptr));
    end
  endtask

  // RPTR holds still once IDLE is set on a stopped ring
  task automatic check_settled(longint unsigned expected_rptr, string what);
    longint unsigned rptr;
    int ar_before;
    ar_before = mem_ar_log.size();
    for (int k = 0; k < 10; k++) begin
      cring_read_rptr(rptr);
      check(rptr == expected_rptr, $sformatf("%s: RPTR 0x%h after IDLE, expected 0x%h", what, rptr, expected_rptr));
      repeat (200) @(posedge clk);
    end
    check(mem_ar_log.size() == ar_before, $sformatf("%s: %0d read bursts after IDLE on a stopped ring", what,
                                                    mem_ar_log.size() - ar_before));
  endtask

  task automatic expect_axi_irq(string what);
    bit [31:0] value;
    rd(REG_IRQ_STATUS, value);
    check(value[IRQ_AXI_ERROR], {what, ": IRQ_AXI_ERROR not set"});
    wr(REG_IRQ_STATUS, 32'(1) << IRQ_AXI_ERROR);
  endtask

  initial begin
    grd_cmd_words_t words[$];
    grd_tb_cfg_t c;
    bit [31:0] value;
    bit [31:0] status;
    longint unsigned start;
    int ar_before;
    int checked;
    bit code[];

    watchdog_cycles = 400_000;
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
    expect_status(STATUS_IDLE, "after the core reset");
    cring_setup(CMD_BASE, 12);
    wait_samples(0, 600);
    refresh_now();
    expect_status(STATUS_IDLE, "running ring with nothing written");

    // IDLE is clear while commands wait for their data, and set once every one is checked
    note("IDLE while commands wait");
    mem_r_stall = 1;
    for (int k = 0; k < 8; k++) begin
      grd_cmd_words_t w;
      w = rate_stopped();
      account(w, predict(w), 1);
      cring_put(w);
    end
    cring_kick();
    repeat (60) @(posedge clk);
    expect_status(32'h0, "eight commands waiting for read data");
    mem_r_stall = 0;
    wait_idle("eight commands", status);
    expect_status(STATUS_IDLE, "eight commands checked");
    check_counts("eight commands checked");

    // WPTR at the ring size stops the ring; the bursts in flight are discarded
    note("WPTR at the ring size with bursts in flight");
    cring_read_rptr(start);
    mem_r_data_stall = 1;
    for (int k = 0; k < 3; k++) begin
      grd_cmd_words_t w;
      w = rate_stopped();
      words.push_back(w);
      cring_put(w);
    end
    ar_before = mem_ar_log.size();
    cring_kick();
    repeat (60) @(posedge clk);
    check(mem_ar_log.size() > ar_before, "testbench: no read burst issued before the WPTR error");
    wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'h1000);
    rd_expect(ring_reg(RING_CMD, REG_RING_CTRL), 32'd12 << 8, "RING_CTRL after a WPTR at the ring size");
    rd_expect(ring_reg(RING_CMD, REG_RING_WPTR), 32'h1000, "WPTR reads back as written");
    expect_status(STATUS_ERROR | STATUS_WPTR_ERROR, "WPTR error with read data held");
    expect_axi_irq("WPTR at the ring size");
    mem_r_data_stall = 0;
    wait_idle("after the WPTR error", status);
    expect_status(STATUS_ERROR | STATUS_WPTR_ERROR | STATUS_IDLE, "settled after the WPTR error");
    check_settled(start, "WPTR error with no command whole");
    check_counts("after the WPTR error");

    // A WPTR written back while ENABLE is clear is not checked; setting ENABLE clears both bits and
    // fetches the commands again
    wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'(cring_wptr));
    expect_status(STATUS_ERROR | STATUS_WPTR_ERROR | STATUS_IDLE, "WPTR back in range while disabled");
    cring_enable(1);
    foreach (words[k]) account(words[k], predict(words[k]), 1);
    words.delete();
    cring_wait(cring_wptr, 8000, "enabled again after the WPTR error");
    wait_idle("enabled again after the WPTR error", status);
    expect_status(STATUS_IDLE, "enabled again after the WPTR error");
    check_counts("enabled again after the WPTR error");

    // Commands whose data has arrived are still checked after a WPTR error, and no more than the
    // reader holds
    note("WPTR error while read data flows");
    mem_r_ready_pct = 100;
    mem_r_lat_min = 2;
    mem_r_lat_max = 2;
    cring_read_rptr(start);
    for (int k = 0; k < 12; k++) begin
      grd_cmd_words_t w;
      w = rate_stopped();
      words.push_back(w);
      cring_put(w);
    end
    cring_kick();
    repeat (40) @(posedge clk);
    wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'h1000 | 32'(cring_wptr));
    wait_idle("WPTR error while data flows", status);
    cring_read_rptr(value);
    checked = int'((64'(value) - start) & 64'hFFF) / 64;
    note($sformatf("%0d of 12 commands checked after the WPTR error", checked));
    check(checked <= 12, $sformatf("RPTR 0x%h past the commands written", value));
    for (int k = 0; k < checked && k < words.size(); k++) account(words[k], predict(words[k]), 1);
    check_settled(64'(value), "WPTR error while data flows");
    check_counts("WPTR error while data flows");
    expect_axi_irq("WPTR error while data flows");
    wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'(cring_wptr));
    cring_enable(1);
    for (int k = checked; k < words.size(); k++) account(words[k], predict(words[k]), 1);
    words.delete();
    cring_wait(cring_wptr, 8000, "enabled again after the second WPTR error");
    check_counts("enabled again after the second WPTR error");
    mem_r_ready_pct = 70;
    mem_r_lat_min = 2;
    mem_r_lat_max = 16;

    // An error response first, then ENABLE set with WPTR out of range: WPTR_ERROR joins ERROR and
    // the last error response keeps its value
    note("WPTR error after an error response");
    begin
      grd_cmd_words_t w;
      w = rate_stopped();
      cring_read_rptr(start);
      mem_r_err_burst[mem_ar_count] = AXI_RESP_SLVERR;
      cring_put(w);
      cring_kick();
      wait_idle("error response", status);
      last_resp = AXI_RESP_SLVERR;
      expect_status(STATUS_ERROR | STATUS_IDLE, "after the error response");
      check_settled(start, "after the error response");
      expect_axi_irq("error response");
      wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'h2000 | 32'(cring_wptr));
      expect_status(STATUS_ERROR | STATUS_IDLE, "WPTR out of range while disabled");
      cring_enable(1);
      rd_expect(ring_reg(RING_CMD, REG_RING_CTRL), 32'd12 << 8, "RING_CTRL after ENABLE with WPTR out of range");
      expect_status(STATUS_ERROR | STATUS_WPTR_ERROR | STATUS_IDLE,
                    "ENABLE with WPTR out of range");
      expect_axi_irq("ENABLE with WPTR out of range");
      check_settled(start, "ENABLE with WPTR out of range");
      wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'(cring_wptr));
      cring_enable(1);
      account(w, predict(w), 1);
      cring_wait(cring_wptr, 8000, "failing command fetched again");
      wait_idle("failing command fetched again", status);
      expect_status(STATUS_IDLE, "failing command fetched again");
      check_counts("failing command fetched again");
    end

    // WPTR bits below 6 are ignored but read back, and a value below the size is no error
    note("WPTR with low bits inside the ring");
    begin
      grd_cmd_words_t w;
      w = rate_stopped();
      account(w, predict(w), 1);
      cring_put(w);
      cring_kick(6'h3F);
      rd_expect(ring_reg(RING_CMD, REG_RING_WPTR), 32'(cring_wptr) | 32'h3F, "WPTR with low bits reads back");
      cring_wait(cring_wptr, 8000, "WPTR with low bits");
      wait_idle("WPTR with low bits", status);
      expect_status(STATUS_IDLE, "WPTR with low bits");
    end

    // A RING_CTRL write that lowers SIZE_LOG2 under WPTR is checked with the values after it
    note("SIZE_LOG2 lowered under WPTR");
    cring_enable(0);
    wait_idle("disabled", status);
    cring_setup(CMD_BASE, 13);
    for (int k = 0; k < 65; k++) begin
      grd_cmd_words_t w;
      w = rate_stopped();
      account(w, predict(w), 1);
      cring_put(w);
    end
    cring_kick();
    cring_wait(cring_wptr, 40_000, "65 commands in an 8 KB ring");
    check(cring_wptr == 64'h1040, "testbench: WPTR not at 0x1040");
    expect_status(STATUS_IDLE, "65 commands in an 8 KB ring");
    wr(ring_reg(RING_CMD, REG_RING_CTRL), (32'd12 << 8) | 32'h1);
    rd_expect(ring_reg(RING_CMD, REG_RING_CTRL), 32'd12 << 8, "RING_CTRL after SIZE_LOG2 lowered under WPTR");
    expect_status(STATUS_ERROR | STATUS_WPTR_ERROR | STATUS_IDLE, "SIZE_LOG2 lowered under WPTR");
    expect_axi_irq("SIZE_LOG2 lowered under WPTR");

    // SIZE_LOG2 outside 12 to 24 acts as the nearer limit
    wr(ring_reg(RING_CMD, REG_RING_CTRL), (32'd30 << 8) | 32'h1);
    expect_status(STATUS_IDLE, "SIZE_LOG2 30 acts as 24");
    wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'h0100_0000);
    expect_status(STATUS_ERROR | STATUS_WPTR_ERROR | STATUS_IDLE, "WPTR of 2^24 with SIZE_LOG2 30");
    expect_axi_irq("WPTR of 2^24");
    wr(ring_reg(RING_CMD, REG_RING_WPTR), 32'h1040);
    wr(ring_reg(RING_CMD, REG_RING_CTRL), (32'd5 << 8) | 32'h1);
    expect_status(STATUS_ERROR | STATUS_WPTR_ERROR | STATUS_IDLE, "WPTR 0x1040 with SIZE_LOG2 5");
    expect_axi_irq("SIZE_LOG2 5");
    check_settled(64'h1040, "after the SIZE_LOG2 errors");
    check_counts("after the SIZE_LOG2 errors");

    // Back to a 4 KB ring from zero
    wr(ring_reg(RING_CMD, REG_RING_CTRL), (32'd12 << 8) | 32'h2);
    cring_setup(CMD_BASE, 12);
    expect_status(STATUS_IDLE, "after CLEAR and ENABLE");
    for (int k = 0; k < 5; k++) begin
      grd_cmd_words_t w;
      w = rate_stopped();
      account(w, predict(w), 1);
      cring_put(w);
    end
    cring_kick();
    cring_wait(cring_wptr, 8000, "after CLEAR");
    wait_idle("after CLEAR", status);
    expect_status(STATUS_IDLE, "at the end");
    check_counts("at the end");
    check(mem_ar_max_outstanding <= 4, $sformatf("%0d read bursts outstanding", mem_ar_max_outstanding));
    note($sformatf("%0d ring commands checked", ring_commands));
    finish_test();
  end
endmodule
